# ctl_ramp_rampdown: RAMP write while the last ramp down still plays
# A point's record is answered before its ramp down has left the DAC, so
# STATUS[0] falls and a RAMP write is accepted while that ramp down plays.
# The point must keep the R it was selected with (Interface Specification,
# sections 4.1 and 7.2), and the next point plays at the new R. DAC trace on.
seed 616
timeout 300000

wr 0x1020 0x00100000
wr 0x1028 6
wr 0x000C 9
trace dac on
wr 0x0004 1

# One point at R 512, then R 1024 as soon as nothing is in flight
wr 0x1000 0x01000100
wr 0x1004 0x00010000
wr 0x1008 0x1C71C71C
wr 0x100C 0x000001C7
wr 0x1010 0x8E38E38E
wr 0x1014 0x000038E3
wr 0x1018 256
wr 0x101C 512
waitrec 0 0 1 100000
poll 0x0008 0x00000000 0x00000001 2000
wr 0x000C 10
wait 400

# One point at R 1024
wr 0x101C 1024
waitrec 0 0 2 100000
poll 0x0008 0x00000000 0x00000001 2000
trace dac off
