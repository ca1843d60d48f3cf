# ctl_ramp_queued: RAMP and LATENCY written while descriptors wait to play
# The settings are global, so a point plays with the ramp length and is
# captured with the latency in force when it plays, not those of its submit.
# Each descriptor is submitted with the enable low, the setting is changed
# while no point is in flight, and the DAC trace and the plant of delay 64
# show which values the points used.
seed 423
timeout 600000
reset
wr 0x000c 0x00000004                         # R = 16
wr 0x0010 0x00000000                         # LAT = 0
noise 0.5
fir 0 0 64 0.8 0.06 -0.02
fir 0 1 64 0.3 -0.11 0.05 0.02
fir 0 3 64 0.05 0.012 -0.004
fir 0 5 64 0.02 -0.005
fir 0 7 64 0.008 0.003
wr 0x1020 0x10000000
wr 0x1024 0x00000000
wr 0x1028 0x0000000c
wr 0x1120 0x11000000
wr 0x1124 0x00000000
wr 0x1128 0x0000000c
trace dac on

# context 0: submitted at R = 16 and LAT = 0, settle 512
wr 0x1000 0x01000100
wr 0x1004 0x00031234
wr 0x1008 0xe38e38e3
wr 0x100c 0x00000e38
wr 0x1010 0xaaaaaaaa
wr 0x1014 0x00002aaa
wr 0x1018 0x00000400
wr 0x101c 0x00000200
poll 0x1038 0x00000001 0x0000000f 20000
wr 0x000c 0x00000008                         # R = 256, the settle of 512 allows it
rd 0x000c 0x00000008
wr 0x0010 0x00000040                         # LAT = 64, the plant delay
rd 0x0010 0x00000040
wr 0x0004 0x00000001
waitrec 0 0 3 100000
poll 0x1038 0x00000000 0x0000000f 20000
poll 0x0008 0x00000000 0x00000001 20000
wait 2000

# context 1: submitted at R = 256, played at R = 32
wr 0x0004 0x00000000
wr 0x1100 0x01000100
wr 0x1104 0x00034321
wr 0x1108 0xc71c71c7
wr 0x110c 0x00005c71
wr 0x1110 0x00000000
wr 0x1114 0x00004000
wr 0x1118 0x00000400
wr 0x111c 0x00000100
poll 0x1138 0x00000001 0x0000000f 20000
wr 0x000c 0x00000005                         # R = 32
rd 0x000c 0x00000005
wr 0x0004 0x00000001
waitrec 0 1 3 100000
poll 0x1138 0x00000000 0x0000000f 20000
end
