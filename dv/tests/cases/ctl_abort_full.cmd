# ctl_abort_full: aborts of a context whose ring is full, with a sweep
# running and four descriptors queued, and submits at once after each abort
# The first abort is followed by four quick submits, which must all queue, and
# the queue then takes exactly one more. The ring is still full, so the new
# sweep cannot run and the ring registers stay busy. The second abort leaves
# the context idle, so a ring write right after it is accepted, and a new
# sweep runs to its end on the restarted ring.
seed 414
timeout 800000

# Context 0: ring of 16 records, context 1: ring of 256 records
wr 0x1020 0x00100000
wr 0x1028 4
wr 0x1120 0x00110000
wr 0x1128 8
wr 0x0004 1

# Context 0: 40 points, then four sweeps of 3 points queued
wr 0x1000 0x01000100
wr 0x1004 0x00280000
wr 0x1008 0xe38e38e3
wr 0x100c 0x00000e38
wr 0x1010 0xc71c71c7
wr 0x1014 0x00001c71
wr 0x1018 0x00000100
wr 0x101c 0x00000040
poll 0x1038 0x00000001 0x0000000f 20000
wr 0x1004 0x00030000
wr 0x101c 64
wr 0x101c 64
wr 0x101c 64
wr 0x101c 64
waitrec 0 0 15 100000
wait 3000
rd 0x102c 15
rd 0x1040 15
rd 0x1048 1
rd 0x1038 0x00000009 0x0000ff1f

# Context 1 runs while context 0 is full
wr 0x1100 0x05000100
wr 0x1104 0x001e3000
wr 0x1108 0x28f5c28f
wr 0x110c 0x00002f5c
wr 0x1110 0x2d82d82d
wr 0x1114 0x000042d8
wr 0x1118 0x0000012c
wr 0x111c 0x00000064
waitrec 0 1 5 100000

# Abort, then four submits at once: all queue behind the first, which starts
wr 0x1034 1
wr 0x101c 64
wr 0x101c 64
wr 0x101c 64
wr 0x101c 64
poll 0x1038 0x00000007 0x0000000f 20000
wr 0x101c 64
rd 0x1038 0x00000009 0x0000ff1f
wr 0x101c 64 slverr
rd 0x1038 0x00000109 0x0000ff1f

# The ring is still full: nothing is written and the ring registers are busy
wr 0x1028 4 slverr
wr 0x1020 0x00100000 slverr
wait 2000
rd 0x102c 15
rd 0x1038 0x00000109 0x0000ff1f
rdlog 0x1048

# Second abort, a ring write at once, then a sweep of 20 points
wr 0x1034 1
wr 0x1028 4
rd 0x102c 0
rd 0x1030 0
rd 0x1038 0x00000100 0x0000ff1f
wr 0x1004 0x00140000
wr 0x101c 64
waitrec 0 0 15 100000
wait 2000
rd 0x102c 15
rd 0x1038 0x00000101 0x0000ff1f
wr 0x1030 10
waitrec 0 0 20 100000
poll 0x1038 0x00000000 0x0000000f 20000
rd 0x102c 4
waitrec 0 1 30 200000
poll 0x1138 0x00000000 0x0000000f 20000
poll 0x0008 0x00000000 0x00000001 20000
rdlog 0x1040
rdlog 0x1048
rd 0x1140 30
rd 0x1148 0
end
