# ctl_cut_ramp: ramp down of points cut by an abort
# Two-point sweeps whose second point is aborted in its ramp up, settle or
# dwell at R 1024, 64 and 16, with S + D not a multiple of 4 at R 16. The
# cut point must ramp down over R samples from where it stands, the samples
# after it must be zero, and the next point must start after its last sample
# (Interface Specification, sections 4.1 and 9). DAC trace on. Each RAMP
# write waits until the last ramp down has left the DAC (ctl_ramp_rampdown).
seed 614
timeout 900000

wr 0x1020 0x00100000
wr 0x1028 8
trace dac on
wr 0x0004 1

wr 0x1000 0x01000100
wr 0x1004 0x00020000
wr 0x1008 0x1C71C71C
wr 0x100C 0x000001C7
wr 0x1010 0x8E38E38E
wr 0x1014 0x000038E3

# R 1024, S 2048, D 1024: cut in the ramp up
poll 0x0008 0x00000000 0x00000001 20000
wait 300
wr 0x000C 10
wr 0x1018 1024
wr 0x101C 2048
waitrec 0 0 1 100000
wait 250
rdlog 0x1038
wr 0x1034 1
rdlog 0x1038
poll 0x1038 0x00000000 0x0000000F 20000
waitrec 0 0 2 100000

# R 1024, S 2048, D 1024: cut in the settle
poll 0x0008 0x00000000 0x00000001 20000
wait 300
wr 0x000C 10
wr 0x1018 1024
wr 0x101C 2048
waitrec 0 0 3 100000
wait 525
rdlog 0x1038
wr 0x1034 1
rdlog 0x1038
poll 0x1038 0x00000000 0x0000000F 20000
waitrec 0 0 4 100000

# R 1024, S 2048, D 1024: cut in the dwell
poll 0x0008 0x00000000 0x00000001 20000
wait 300
wr 0x000C 10
wr 0x1018 1024
wr 0x101C 2048
waitrec 0 0 5 100000
wait 775
rdlog 0x1038
wr 0x1034 1
rdlog 0x1038
poll 0x1038 0x00000000 0x0000000F 20000
waitrec 0 0 6 100000

# R 64, S 4096, D 1024: cut in the settle
poll 0x0008 0x00000000 0x00000001 20000
wait 300
wr 0x000C 6
wr 0x1018 1024
wr 0x101C 4096
waitrec 0 0 7 100000
wait 300
rdlog 0x1038
wr 0x1034 1
rdlog 0x1038
poll 0x1038 0x00000000 0x0000000F 20000
waitrec 0 0 8 100000

# R 64, S 64, D 4096: cut in the dwell
poll 0x0008 0x00000000 0x00000001 20000
wait 300
wr 0x000C 6
wr 0x1018 4096
wr 0x101C 64
waitrec 0 0 9 100000
wait 600
rdlog 0x1038
wr 0x1034 1
rdlog 0x1038
poll 0x1038 0x00000000 0x0000000F 20000
waitrec 0 0 10 100000

# R 16, S 65, D 4096: cut in the dwell
poll 0x0008 0x00000000 0x00000001 20000
wait 300
wr 0x000C 4
wr 0x1018 4096
wr 0x101C 65
waitrec 0 0 11 100000
wait 600
rdlog 0x1038
wr 0x1034 1
rdlog 0x1038
poll 0x1038 0x00000000 0x0000000F 20000
waitrec 0 0 12 100000

poll 0x0008 0x00000000 0x00000001 20000
trace dac off
