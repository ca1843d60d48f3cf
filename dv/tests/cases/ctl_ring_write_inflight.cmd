# Ring base and size writes while a record of the idle context still waits
# in the writer behind a stalled write address channel: after the sweep's
# last selection, after an abort that cut a point, and after a record write
# halt. Each is refused, and the waiting records land on the old ring
seed 1701
timeout 600000
axilat 20 40

# Context 0: ring of 64 at 0x00700000, context 1: ring of 64 at 0x00710000
wr 0x1020 0x00700000
wr 0x1028 6
wr 0x1120 0x00710000
wr 0x1128 6
wr 0x0004 1

# Round 0: one point, its sweep ends at its selection while AWREADY is low
awstall 4000
wr 0x1000 0x01000100
wr 0x1004 0x00010000
wr 0x1008 0xE38E38E4
wr 0x100C 0x00000E38
wr 0x1010 0xE38E38E4
wr 0x1014 0x00000E38
wr 0x1018 256
wr 0x101C 64
poll 0x1038 0x00000000 0x0000000F 2000
rd 0x0008 0x00000001 0x00000001
wr 0x1020 0x00780000 slverr
wr 0x1024 0x00000001 slverr
wr 0x1028 5 slverr
wr 0x1030 5
rd 0x102C 0
rd 0x1020 0x00700000
rd 0x1028 6
wr 0x1030 0
waitrec 0 0 1 20000
poll 0x0008 0x00000000 0x00000001 20000
wait 2000
rd 0x102C 1
rd 0x1040 1

# Round 1: five points of D 20,000, aborted in the dwell of point 1 with
# the stall holding the records of points 0 and 1
wr 0x1000 0x01000100
wr 0x1004 0x00050000
wr 0x1008 0xC71C71C7
wr 0x100C 0x00001C71
wr 0x1010 0x22222222
wr 0x1014 0x00002222
wr 0x1018 20000
wr 0x101C 64
wait 4900
awstall 20000
wait 1100
wr 0x1034 1
poll 0x1038 0x00000000 0x0000000F 2000
wr 0x1020 0x00780000 slverr
wr 0x1028 5 slverr
rd 0x102C 1
rd 0x1040 1
waitrec 0 0 3 40000
poll 0x0008 0x00000000 0x00000001 20000
wait 2000
rd 0x102C 3
rd 0x1040 3

# Round 2: slot 4 answers SLVERR after 600 cycles, and the records taken
# behind it wait in the writer, first for a free burst and then behind the
# stall. The ring stays refused until they are written on the old ring
axilat 600 600
axierr wr 0x00700100 0x00700140
wr 0x1000 0x01000100
wr 0x1004 0x00080000
wr 0x1008 0xAAAAAAAB
wr 0x100C 0x00002AAA
wr 0x1010 0x49F49F4A
wr 0x1014 0x0000349F
wr 0x1018 256
wr 0x101C 64
poll 0x1038 0x00000010 0x0000001F 20000
awstall 3000
wr 0x1020 0x00780000 slverr
wr 0x1028 5 slverr
rd 0x102C 4
rd 0x1038 0x00000E10 0x0000FF1F
rdlog 0x1040
wait 4000
poll 0x0008 0x00000000 0x00000001 20000
wait 3000
rd 0x102C 4
rdlog 0x1040

# The ring then restarts at the new base, and context 1 was never held up
axierr off
axilat 20 40
wr 0x1020 0x00780000
wr 0x1028 5
rd 0x102C 0
rd 0x1038 0x00000E00 0x0000FF1F
wr 0x101C 64
wr 0x1100 0x01000100
wr 0x1104 0x00040000
wr 0x1108 0x71C71C72
wr 0x110C 0x0000471C
wr 0x1110 0xB60B60B6
wr 0x1114 0x00004B60
wr 0x1118 256
wr 0x111C 64
waitrec 0 0 8 40000
waitrec 0 1 4 40000
poll 0x1038 0x00000000 0x0000000F 20000
wait 2000
rd 0x102C 8
rd 0x112C 4
