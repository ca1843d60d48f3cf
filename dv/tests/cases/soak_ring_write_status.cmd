# soak_ring_write_status: ring and global writes once STATUS shows no point in flight
seed 10
timeout 200000
reset
axilat 70 80
axibp b 85

# Ring of context 0
wr 0x1020 0x10000000
wr 0x1024 0x00000000
wr 0x1028 0x0000000a
wr 0x0004 0x00000001                         # enable

# One RL point, D = 256, S = 64
wr 0x1000 0x01000100
wr 0x1004 0x00010000
wr 0x1008 0x1c71c71c
wr 0x100c 0x000011c7
wr 0x1010 0x00000000
wr 0x1014 0x00000000
wr 0x1018 0x00000100
wr 0x101c 0x00000040

# Context idle, then no point in flight
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
poll 0x0008 0x0 0x1 20000                    # no point in flight

# With no point in flight the record has its OKAY already, and the idle
# context takes a ring write and the instance a RAMP write
waitrec 0 0 1 1
wr 0x1020 0x10080000
wr 0x000c 0x00000004                         # R = 16
end
