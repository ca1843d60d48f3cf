# ctl_queued_bind_alone: the queued sweep of ctl_queued_bind with the other contexts idle
# The sweeps of context 0 of ctl_queued_bind alone. STATUS read 20 cycles
# after the first sample of the first sweep's last point must show the second
# sweep running and none queued, and it must keep the bank active then
# (Interface Specification, section 5.3). DAC trace on.
#@ bound 0 0
seed 642
timeout 400000
reset
wr 0x0010 0x00000040                         # LAT = 64
fir 0 0 64 0.8 0.04 -0.02
fir 0 1 64 0.3 -0.06 0.03
wr 0x1020 0x10000000
wr 0x1028 0x00000008

# two tables of two grid points, E_T 1 in the first and 0.5 in the second
mem 0x6000010 00000000000000000000003200004000
mem 0x6000050 00000000000000000000003200004000
mem 0x6100010 00000000000000000000003100004000
mem 0x6100050 00000000000000000000003100004000
wr 0x0040 0x06000000
wr 0x0044 0x00000000
wr 0x0048 0x00000000
wr 0x004c 0x00000000
wr 0x0050 0x00000000
wr 0x0054 0x00008000                         # step 2^47
wr 0x0058 0x00000002                         # two grid points
wr 0x005c 0x00000001                         # load bank 1
poll 0x0060 0x0 0x8 100000                   # load finished
wr 0x005c 0x00000002                         # bank 1 active
wr 0x0040 0x06100000
wr 0x005c 0x00000001                         # load bank 0
poll 0x0060 0x0 0x8 100000                   # load finished
rd 0x0060 0x07 0x0f                          # bank 1 active, both valid
trace dac on

# ctx 0 runs two points of D 4000 with an RL sweep queued behind
wr 0x1000 0x01000100
wr 0x1004 0x00022468
wr 0x1008 0xe38e38e4
wr 0x100c 0x00000e38
wr 0x1010 0xc71c71c7
wr 0x1014 0x00001c71
wr 0x1018 0x00000fa0
wr 0x101c 0x00000100
poll 0x1038 0x1 0xf 2000                     # first sweep running
wr 0x1000 0x01000100
wr 0x1004 0x00024321
wr 0x1008 0xaaaaaaab
wr 0x100c 0x00002aaa
wr 0x1010 0x1c71c71c
wr 0x1014 0x000031c7
wr 0x1018 0x00000400
wr 0x101c 0x00000100
rd 0x1038 0x3 0xf                            # second sweep queued
wr 0x0004 0x00000001                         # enable

# 20 cycles after the first sample of the last point the second sweep has started
waitdac 0 0x1c71c71c71c7 0x2468 20 5000      # last point of the first sweep
rdlog 0x1038
wr 0x005c 0x00000002                         # bank 0 active
rd 0x0060 0x26 0x2f                          # bank 1 still in use

waitrec 0 0 4 100000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
trace dac off
end
