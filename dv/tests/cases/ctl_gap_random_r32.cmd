# ctl_gap_random_r32: next point start while sweeps start at random times, R 32
seed 932
timeout 600000
reset
wr 0x000c 0x00000005                         # R = 32
wr 0x0010 0x00000040                         # LAT = 64
wr 0x1020 0x10000000
wr 0x1024 0x00000000
wr 0x1028 0x00000008
wr 0x1120 0x11000000
wr 0x1124 0x00000000
wr 0x1128 0x00000008
wr 0x1220 0x12000000
wr 0x1224 0x00000000
wr 0x1228 0x00000008
wr 0x1320 0x13000000
wr 0x1324 0x00000000
wr 0x1328 0x00000008
wr 0x1420 0x14000000
wr 0x1424 0x00000000
wr 0x1428 0x00000008
wr 0x1520 0x15000000
wr 0x1524 0x00000000
wr 0x1528 0x00000008
wr 0x1620 0x16000000
wr 0x1624 0x00000000
wr 0x1628 0x00000008
wr 0x1720 0x17000000
wr 0x1724 0x00000000
wr 0x1728 0x00000008
trace dac on
wr 0x0004 0x00000001                         # enable

# staging words, points per context 3 1 3 3 3 3 3 2
wr 0x1000 0x01000100
wr 0x1004 0x00030000
wr 0x1008 0x00000000
wr 0x100c 0x00000400
wr 0x1010 0x00000000
wr 0x1014 0x00000401
wr 0x1018 0x00000100
wr 0x1100 0x01000100
wr 0x1104 0x00012000
wr 0x1108 0x00000000
wr 0x110c 0x00000800
wr 0x1110 0x00000000
wr 0x1114 0x00000801
wr 0x1118 0x00000100
wr 0x1200 0x01000100
wr 0x1204 0x00034000
wr 0x1208 0x00000000
wr 0x120c 0x00000c00
wr 0x1210 0x00000000
wr 0x1214 0x00000c01
wr 0x1218 0x00000100
wr 0x1300 0x01000100
wr 0x1304 0x00036000
wr 0x1308 0x00000000
wr 0x130c 0x00001000
wr 0x1310 0x00000000
wr 0x1314 0x00001001
wr 0x1318 0x00000100
wr 0x1400 0x01000100
wr 0x1404 0x00038000
wr 0x1408 0x00000000
wr 0x140c 0x00001400
wr 0x1410 0x00000000
wr 0x1414 0x00001401
wr 0x1418 0x00000100
wr 0x1500 0x01000100
wr 0x1504 0x0003a000
wr 0x1508 0x00000000
wr 0x150c 0x00001800
wr 0x1510 0x00000000
wr 0x1514 0x00001801
wr 0x1518 0x00000100
wr 0x1600 0x01000100
wr 0x1604 0x0003c000
wr 0x1608 0x00000000
wr 0x160c 0x00001c00
wr 0x1610 0x00000000
wr 0x1614 0x00001c01
wr 0x1618 0x00000100
wr 0x1700 0x01000100
wr 0x1704 0x0002e000
wr 0x1708 0x00000000
wr 0x170c 0x00002000
wr 0x1710 0x00000000
wr 0x1714 0x00002001
wr 0x1718 0x00000100

# 40 sweeps in turn to contexts 0 to 7
wr 0x101c 0x00000040                         # ctx 0 sweep 1
wait 39
wr 0x111c 0x00000040                         # ctx 1 sweep 1
wait 30
wr 0x121c 0x00000040                         # ctx 2 sweep 1
wait 4
wr 0x131c 0x00000040                         # ctx 3 sweep 1
wait 45
wr 0x141c 0x00000040                         # ctx 4 sweep 1
wait 0
wr 0x151c 0x00000040                         # ctx 5 sweep 1
wait 25
wr 0x161c 0x00000040                         # ctx 6 sweep 1
wait 35
wr 0x171c 0x00000040                         # ctx 7 sweep 1
wait 132
wr 0x101c 0x00000040                         # ctx 0 sweep 2
wait 28
wr 0x111c 0x00000040                         # ctx 1 sweep 2
wait 55
wr 0x121c 0x00000040                         # ctx 2 sweep 2
wait 73
wr 0x131c 0x00000040                         # ctx 3 sweep 2
wait 54
wr 0x141c 0x00000040                         # ctx 4 sweep 2
wait 87
wr 0x151c 0x00000040                         # ctx 5 sweep 2
wait 57
wr 0x161c 0x00000040                         # ctx 6 sweep 2
wait 136
wr 0x171c 0x00000040                         # ctx 7 sweep 2
wait 25
wr 0x101c 0x00000040                         # ctx 0 sweep 3
wait 106
wr 0x111c 0x00000040                         # ctx 1 sweep 3
wait 91
wr 0x121c 0x00000040                         # ctx 2 sweep 3
wait 56
wr 0x131c 0x00000040                         # ctx 3 sweep 3
wait 148
wr 0x141c 0x00000040                         # ctx 4 sweep 3
wait 3
wr 0x151c 0x00000040                         # ctx 5 sweep 3
wait 94
wr 0x161c 0x00000040                         # ctx 6 sweep 3
wait 119
wr 0x171c 0x00000040                         # ctx 7 sweep 3
wait 144
wr 0x101c 0x00000040                         # ctx 0 sweep 4
wait 103
wr 0x111c 0x00000040                         # ctx 1 sweep 4
wait 88
wr 0x121c 0x00000040                         # ctx 2 sweep 4
wait 75
wr 0x131c 0x00000040                         # ctx 3 sweep 4
wait 53
wr 0x141c 0x00000040                         # ctx 4 sweep 4
wait 22
wr 0x151c 0x00000040                         # ctx 5 sweep 4
wait 127
wr 0x161c 0x00000040                         # ctx 6 sweep 4
wait 2
wr 0x171c 0x00000040                         # ctx 7 sweep 4
wait 79
wr 0x101c 0x00000040                         # ctx 0 sweep 5
wait 1
wr 0x111c 0x00000040                         # ctx 1 sweep 5
wait 77
wr 0x121c 0x00000040                         # ctx 2 sweep 5
wait 105
wr 0x131c 0x00000040                         # ctx 3 sweep 5
wait 113
wr 0x141c 0x00000040                         # ctx 4 sweep 5
wait 112
wr 0x151c 0x00000040                         # ctx 5 sweep 5
wait 130
wr 0x161c 0x00000040                         # ctx 6 sweep 5
wait 29
wr 0x171c 0x00000040                         # ctx 7 sweep 5
wait 20

# completion
waitrec 0 0 15 200000
waitrec 0 1 5 200000
waitrec 0 2 15 200000
waitrec 0 3 15 200000
waitrec 0 4 15 200000
waitrec 0 5 15 200000
waitrec 0 6 15 200000
waitrec 0 7 10 200000
poll 0x0008 0x00000000 0x00000001 20000      # no point in flight
trace dac off
end
