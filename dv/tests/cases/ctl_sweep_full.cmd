# ctl_sweep_full: a linear sweep of 65,535 points over the whole band played
# to its last point, into a ring of 65,536 records that it leaves exactly full
# Every tuning word is compared with f_start + floor(i x span / 65,534), so a
# step generator that drifts over the sweep shows at its later points. The
# ring then holds 65,535 records, so a further point waits and counts one
# overflow, and a tail write lets it run with the head wrapping to 0.
seed 420
timeout 7000000

wr 0x1020 0x40000000
wr 0x1024 0x00000000
wr 0x1028 16
wr 0x0004 1

# Context 0: RL, 65,535 points from 1 Hz words up to 800 MHz
wr 0x1000 0x01000100
wr 0x1004 0xffff0000
wr 0x1008 0x00000001
wr 0x100c 0x00000000
wr 0x1010 0x1c71c71c
wr 0x1014 0x000071c7
wr 0x1018 256
wr 0x101c 64
waitrec 0 0 65535 6500000
poll 0x1038 0x00000000 0x0000000f 20000
poll 0x0008 0x00000000 0x00000001 20000
rd 0x102c 0x0000ffff
rd 0x1040 65535
rd 0x1048 0

# One more point finds the ring full, then runs after a tail write
wr 0x1004 0x00010000
wr 0x101c 64
wait 3000
rd 0x102c 0x0000ffff
rd 0x1038 0x00000001 0x0000000f
rd 0x1048 1
wr 0x1030 0x8000
waitrec 0 0 65536 20000
poll 0x1038 0x00000000 0x0000000f 20000
rd 0x102c 0
rd 0x1040 65536
end
