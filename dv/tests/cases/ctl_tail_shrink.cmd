# RING_TAIL writes that take room away: a ring made full before its first
# point, then a tail behind the head across the wrap
seed 151
timeout 600000

# Context 0: ring of 16 records made full by a tail of 1 at head 0
wr 0x1020 0x00100000
wr 0x1028 4
wr 0x1030 1
rd 0x1030 1
wr 0x1120 0x00110000
wr 0x1128 6
wr 0x0004 1

# Context 0: 30 points, context 1: 6 points
wr 0x1000 0x01000100
wr 0x1004 0x001E0000
wr 0x1008 0xE38E38E3
wr 0x100C 0x00000E38
wr 0x1010 0xC71C71C7
wr 0x1014 0x00001C71
wr 0x1018 256
wr 0x101C 64
wr 0x1100 0x01000100
wr 0x1104 0x00060000
wr 0x1108 0x55555555
wr 0x110C 0x00001555
wr 0x1110 0x8E38E38E
wr 0x1114 0x000038E3
wr 0x1118 256
wr 0x111C 64

# Nothing of context 0 is selected, context 1 runs
waitrec 0 1 6 100000
wait 3000
rd 0x102C 0
rd 0x1040 0
rd 0x1048 1
rd 0x1038 0x00000001 0x0000001F

# Tail back to the head: 15 records, then full again at head 15
wr 0x1030 0
waitrec 0 0 15 100000
wait 3000
rd 0x102C 15
rd 0x1048 2

# Tail behind the head across the wrap: three more records, head 2
wr 0x1030 3
waitrec 0 0 18 100000
wait 3000
rd 0x102C 2
rd 0x1040 18
rd 0x1048 3

# Drain
wr 0x1030 2
waitrec 0 0 30 100000
poll 0x1038 0x00000000 0x0000000F 20000
rd 0x102C 14
rd 0x1040 30
