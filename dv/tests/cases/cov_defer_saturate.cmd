ninst 4
# A context deferred three times returns to the backlog while another
# context's urgent claim waits, its ring room taken away and given back by
# tail writes
seed 917
timeout 400000

# Instance 1: one RL point at 300 MHz, D 262144
inst 1
wr 0x1020 0x00900000
wr 0x1028 4
wr 0x0004 1
wr 0x1000 0x01000200
wr 0x1004 0x00010000
wr 0x1008 0xAAAAAAAA
wr 0x100C 0x00002AAA
wr 0x1010 0xAAAAAAAA
wr 0x1014 0x00002AAA
wr 0x1018 262144
wr 0x101C 64
wait 300

# Instance 0 rings
inst 0
wr 0x1020 0x00A00000
wr 0x1028 4
wr 0x1120 0x00A10000
wr 0x1128 4
wr 0x1220 0x00A20000
wr 0x1228 4
wr 0x0004 1

# Context 1 on the same tone, urgent at once and left waiting, then its room
# is taken away so that the claim drops
wr 0x1100 0x01000100
wr 0x1104 0x00010000
wr 0x1108 0xAAAAAAAA
wr 0x110C 0x00002AAA
wr 0x1110 0xAAAAAAAA
wr 0x1114 0x00002AAA
wr 0x1118 256
wr 0x111C 64
wait 200
wr 0x1130 1
wait 200

# Context 0 on the same tone with weight 15, context 2 two points at 100 and
# 200 MHz, both backlogged before the enable
wr 0x0004 0
wr 0x1000 0x0F000100
wr 0x1004 0x00010000
wr 0x1008 0xAAAAAAAA
wr 0x100C 0x00002AAA
wr 0x1010 0xAAAAAAAA
wr 0x1014 0x00002AAA
wr 0x1018 256
wr 0x101C 64
wr 0x1200 0x01000100
wr 0x1204 0x00020000
wr 0x1208 0xE38E38E3
wr 0x120C 0x00000E38
wr 0x1210 0xC71C71C7
wr 0x1214 0x00001C71
wr 0x1218 16384
wr 0x121C 64
wait 100
wr 0x0004 1

# Context 2 passes context 0 twice. Context 1 returns while the second point
# plays, and context 0 is deferred a third time as that urgent claim waits
wait 7000
wr 0x1130 0
wait 6000

# Context 1 drops its claim and context 0, now urgent, claims
wr 0x1130 1
wait 200

# Context 0 drops its claim, context 1 claims again, and context 0 returns
# to the backlog while that claim waits, so it is not passed over by it
wr 0x1030 1
wait 200
wr 0x1130 0
wait 200
wr 0x1030 0

waitrec 0 1 1 200000
waitrec 0 0 1 50000
waitrec 0 2 2 50000
waitrec 1 0 1 50000
wait 2000
rdlog 0x1044
rdlog 0x1144
rdlog 0x1244
rdlog 0x1048
rdlog 0x1148
