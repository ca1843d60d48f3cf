# ctl_ring_max: the largest ring and rings that cross the 4 GB line
# Context 0 has a ring of 65,536 records 1 KB below the 4 GB line, so its
# record 16 is the first above the line. Its room is worked at the edges of
# the 16-bit indices: a tail on the slot past the head, a tail of 0xFFFF and
# a tail behind the head. Context 1 has a ring of 16 records 512 bytes below
# the 8 GB line, whose writes cross the line and wrap back below it.
seed 415
timeout 800000

wr 0x1020 0xfffffc00
wr 0x1024 0x00000000
wr 0x1028 16
rd 0x1028 16
wr 0x1120 0xfffffe00
wr 0x1124 0x00000001
wr 0x1128 4

# A tail of 1 at head 0 makes the ring full before its first point
wr 0x1030 1
rd 0x1030 1
wr 0x0004 1
wr 0x1000 0x03000100
wr 0x1004 0x00180101
wr 0x1008 0xe38e38e3
wr 0x100c 0x00000e38
wr 0x1010 0xc71c71c7
wr 0x1014 0x00001c71
wr 0x1018 0x00000100
wr 0x101c 0x00000040
wait 3000
rd 0x102c 0
rd 0x1038 0x00000001 0x0000001f
rd 0x1048 1

# Context 1 runs meanwhile and crosses the 8 GB line at its record 8
wr 0x1100 0x07000100
wr 0x1104 0x000c0202
wr 0x1108 0x28f5c28f
wr 0x110c 0x00002f5c
wr 0x1110 0x2d82d82d
wr 0x1114 0x000042d8
wr 0x1118 0x0000012c
wr 0x111c 0x00000064
waitrec 0 1 12 100000
rd 0x112c 12

# Tail 0 empties the ring of context 0, whose 24 points cross the 4 GB line
wr 0x1030 0
waitrec 0 0 24 100000
poll 0x1038 0x00000000 0x0000000f 20000
rd 0x102c 24

# The tail on the slot past the head: full again
wr 0x1030 25
wr 0x1004 0x00040303
wr 0x101c 64
wait 3000
rd 0x102c 24
rd 0x1038 0x00000001 0x0000001f
rdlog 0x1048

# A tail of 0xFFFF gives room again
wr 0x1030 0x0000ffff
rd 0x1030 0x0000ffff
waitrec 0 0 28 100000
poll 0x1038 0x00000000 0x0000000f 20000
rd 0x102c 28

# A tail behind the head leaves room across the index wrap, then the slot past the head
wr 0x1030 3
wr 0x1004 0x00050404
wr 0x101c 64
waitrec 0 0 33 100000
poll 0x1038 0x00000000 0x0000000f 20000
rd 0x102c 33
wr 0x1030 34
wr 0x1004 0x00020505
wr 0x101c 64
wait 3000
rd 0x102c 33
wr 0x1030 33
waitrec 0 0 35 100000
poll 0x1038 0x00000000 0x0000000f 20000
rd 0x102c 35

# Context 1: ten more records wrap the ring back below the 8 GB line
wr 0x1130 12
rd 0x1130 0x0000000c
wr 0x1104 0x000a0606
wr 0x111c 100
waitrec 0 1 22 100000
poll 0x1138 0x00000000 0x0000000f 20000
rd 0x112c 6
poll 0x0008 0x00000000 0x00000001 20000
rdlog 0x1040
rdlog 0x1140
rdlog 0x1148
end
