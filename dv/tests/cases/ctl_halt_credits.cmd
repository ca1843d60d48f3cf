# ctl_halt_credits: pipeline credits after repeated record write halts
# Every record of context 7 answers SLVERR after 300 cycles, so each of six
# sweeps of shortest points halts with several later points of the context
# already taken, written or dropped. Each of those must return its credit.
# Context 0 plays 60 back-to-back points before and after the halts with the
# DAC trace on, so a lost credit shows as a longer gap between its points or
# as a hang.
seed 425
timeout 900000
reset
wr 0x000c 0x00000005                         # R = 32
wr 0x0010 0x00000040                         # LAT = 64
fir 0 0 64 0.8 0.06 -0.02
fir 0 1 64 0.3 -0.11 0.05 0.02
wr 0x1020 0x10000000
wr 0x1024 0x00000000
wr 0x1028 0x0000000c
wr 0x1720 0x17000000
wr 0x1724 0x00000000
wr 0x1728 0x0000000c
trace dac on
wr 0x0004 0x00000001

# context 0: 60 back-to-back points before the halts
wr 0x1000 0x01000100
wr 0x1004 0x003c0100
wr 0x1008 0xe38e38e3
wr 0x100c 0x00000e38
wr 0x1010 0x38e38e38
wr 0x1014 0x0000638e
wr 0x1018 0x00000100
wr 0x101c 0x00000040
waitrec 0 0 60 100000
poll 0x1038 0x00000000 0x0000000f 20000

# six halts of context 7 with late write responses
axilat 300 300
axierr wr 0x17000000 0x18000000
# halt 0
wr 0x1728 0x0000000c
wr 0x1700 0x0f000100
wr 0x1704 0x00140700
wr 0x1708 0x55555555
wr 0x170c 0x00001555
wr 0x1710 0xc71c71c7
wr 0x1714 0x00005c71
wr 0x1718 0x00000100
wr 0x171c 0x00000040
poll 0x1738 0x00000e10 0x0000ff1f 50000
wait 3000
# halt 1
wr 0x1728 0x0000000c
wr 0x171c 0x00000040
poll 0x1738 0x00000e10 0x0000ff1f 50000
wait 3000
# halt 2
wr 0x1728 0x0000000c
wr 0x171c 0x00000040
poll 0x1738 0x00000e10 0x0000ff1f 50000
wait 3000
# halt 3
wr 0x1728 0x0000000c
wr 0x171c 0x00000040
poll 0x1738 0x00000e10 0x0000ff1f 50000
wait 3000
# halt 4
wr 0x1728 0x0000000c
wr 0x171c 0x00000040
poll 0x1738 0x00000e10 0x0000ff1f 50000
wait 3000
# halt 5
wr 0x1728 0x0000000c
wr 0x171c 0x00000040
poll 0x1738 0x00000e10 0x0000ff1f 50000
wait 3000
axierr off
axilat 0 4

# context 0: 60 more back-to-back points after the halts
wr 0x1004 0x003c0200
wr 0x101c 0x00000040
waitrec 0 0 120 100000
poll 0x1038 0x00000000 0x0000000f 20000
poll 0x0008 0x00000000 0x00000001 20000
rd 0x1040 120
rdlog 0x1740
end
