# ctl_clear_overflows_meet: OVERFLOWS clears taken beside the count of a head point
seed 83
timeout 900000
reset
wr 0x000c 0x00000004                         # R = 16
wr 0x0010 0x00000040                         # LAT = 64
wr 0x1020 0x10000000
wr 0x1024 0x00000000
wr 0x1028 0x0000000a
wr 0x0004 0x00000001                         # enable
wr 0x1220 0x12000000
wr 0x1224 0x00000000
wr 0x1228 0x00000004
# ctx 2: fifteen points fill its ring
wr 0x1200 0x01000100
wr 0x1204 0x000f0000
wr 0x1208 0xc71c71c7
wr 0x120c 0x00001c71
wr 0x1210 0xc71c71c7
wr 0x1214 0x00001c71
wr 0x1218 0x00000100
wr 0x121c 0x00000040
waitrec 0 2 15 200000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wr 0x1320 0x13000000
wr 0x1324 0x00000000
wr 0x1328 0x00000004
# ctx 3: fifteen points fill its ring
wr 0x1300 0x01000100
wr 0x1304 0x000f0000
wr 0x1308 0x4fa4fa50
wr 0x130c 0x000024fa
wr 0x1310 0x4fa4fa50
wr 0x1314 0x000024fa
wr 0x1318 0x00000100
wr 0x131c 0x00000040
waitrec 0 3 15 200000
poll 0x1338 0x0 0xf 20000                    # ctx 3 idle

# ctx 3 keeps a head point waiting on its full ring
wr 0x1300 0x01000100
wr 0x1304 0x00010000
wr 0x1308 0x4fa4fa50
wr 0x130c 0x000024fa
wr 0x1310 0x4fa4fa50
wr 0x1314 0x000024fa
wr 0x1318 0x00000100
wr 0x131c 0x00000040                         # ctx 3: one point
wait 200
rdlog 0x1348
wr 0x1000 0x01000100
wr 0x1004 0x00010000
wr 0x1008 0xe38e38e4
wr 0x100c 0x00000e38
wr 0x1010 0xe38e38e4
wr 0x1014 0x00000e38
wr 0x1018 0x00000400
wr 0x1200 0x01000100
wr 0x1204 0x00010000
wr 0x1208 0xc71c71c7
wr 0x120c 0x00001c71
wr 0x1210 0xc71c71c7
wr 0x1214 0x00001c71
wr 0x1218 0x00000100

# read at + 1 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 1 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 2 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 2 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 3 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 3 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 4 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 4 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 5 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 5 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 6 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 6 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 7 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 7 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 8 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 8 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 9 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 9 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 10 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 10 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 11 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 11 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 12 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 12 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 13 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 13 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 14 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 14 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 15 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 15 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 16 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 16 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 17 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 17 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 18 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 18 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 19 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 19 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 20 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 20 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 21 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 21 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 22 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 22 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 23 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 23 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 24 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 24 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 25 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 25 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 26 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 26 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 27 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 27 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 28 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 28 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 29 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 29 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 30 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 30 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 31 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 31 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 32 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 32 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 33 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 33 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 34 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 34 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 35 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 35 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 36 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 36 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 37 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 37 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 38 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 38 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 39 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 39 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 40 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 40 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 41 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 41 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 42 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 42 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 43 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 43 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 44 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 44 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 45 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 45 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 46 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 46 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 47 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 47 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 48 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 48 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 49 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 49 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 50 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 50 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 51 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 51 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 52 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 52 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 53 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 53 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 54 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 54 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 55 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 55 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 56 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 56 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 57 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 57 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 58 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 58 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 59 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 59 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 60 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 60 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 61 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 61 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 62 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 62 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 63 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 63 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 64 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 64 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 65 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 65 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 66 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 66 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 67 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 67 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 68 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 68 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 69 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 69 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 70 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 70 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 71 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 71 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 72 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 72 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 73 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 73 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 74 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 74 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 75 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 75 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 76 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 76 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 77 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 77 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 78 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 78 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 79 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 79 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 80 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 80 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 81 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 81 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 82 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 82 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 83 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 83 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 84 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 84 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 85 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 85 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 86 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 86 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 87 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 87 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 88 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 88 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 89 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 89 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 90 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 90 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 91 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 91 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 92 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 92 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 93 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 93 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 94 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 94 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 95 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 95 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 96 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 96 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 97 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 97 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 98 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 98 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 99 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 99 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 100 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 100 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 101 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 101 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 102 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 102 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 103 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 103 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 104 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 104 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 105 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 105 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 106 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 106 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 107 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 107 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 108 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 108 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 109 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 109 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 110 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 110 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 111 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 111 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 112 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 112 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 113 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 113 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 114 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 114 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 115 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 115 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 116 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 116 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 117 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 117 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 118 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 118 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 119 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 119 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# read at + 120 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacrd 120 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 1 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 1 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 2 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 2 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 3 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 3 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 4 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 4 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 5 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 5 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 6 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 6 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 7 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 7 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 8 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 8 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 9 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 9 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 10 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 10 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 11 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 11 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 12 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 12 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 13 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 13 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 14 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 14 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 15 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 15 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 16 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 16 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 17 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 17 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 18 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 18 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 19 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 19 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 20 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 20 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 21 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 21 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 22 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 22 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 23 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 23 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 24 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 24 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 25 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 25 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 26 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 26 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 27 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 27 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 28 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 28 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 29 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 29 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 30 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 30 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 31 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 31 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 32 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 32 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 33 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 33 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 34 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 34 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 35 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 35 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 36 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 36 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 37 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 37 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 38 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 38 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 39 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 39 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 40 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 40 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 41 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 41 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 42 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 42 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 43 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 43 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 44 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 44 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 45 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 45 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 46 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 46 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 47 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 47 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 48 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 48 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 49 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 49 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 50 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 50 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 51 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 51 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 52 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 52 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 53 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 53 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 54 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 54 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 55 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 55 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 56 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 56 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 57 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 57 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 58 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 58 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 59 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 59 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 60 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 60 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 61 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 61 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 62 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 62 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 63 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 63 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 64 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 64 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 65 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 65 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 66 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 66 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 67 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 67 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 68 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 68 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 69 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 69 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 70 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 70 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 71 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 71 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 72 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 72 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 73 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 73 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 74 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 74 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 75 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 75 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 76 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 76 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 77 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 77 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 78 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 78 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 79 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 79 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 80 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 80 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 81 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 81 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 82 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 82 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 83 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 83 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 84 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 84 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 85 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 85 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 86 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 86 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 87 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 87 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 88 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 88 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 89 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 89 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 90 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 90 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 91 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 91 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 92 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 92 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 93 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 93 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 94 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 94 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 95 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 95 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 96 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 96 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 97 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 97 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 98 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 98 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 99 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 99 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 100 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 100 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 101 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 101 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 102 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 102 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 103 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 103 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 104 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 104 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 105 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 105 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 106 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 106 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 107 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 107 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 108 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 108 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 109 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 109 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 110 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 110 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 111 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 111 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 112 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 112 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 113 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 113 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 114 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 114 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 115 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 115 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 116 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 116 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 117 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 117 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 118 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 118 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 119 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 119 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 2 at + 120 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 120 0x1248 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 1 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 1 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 2 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 2 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 3 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 3 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 4 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 4 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 5 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 5 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 6 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 6 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 7 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 7 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 8 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 8 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 9 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 9 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 10 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 10 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 11 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 11 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 12 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 12 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 13 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 13 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 14 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 14 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 15 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 15 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 16 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 16 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 17 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 17 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 18 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 18 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 19 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 19 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 20 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 20 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 21 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 21 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 22 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 22 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 23 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 23 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 24 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 24 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 25 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 25 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 26 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 26 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 27 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 27 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 28 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 28 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 29 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 29 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 30 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 30 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 31 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 31 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 32 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 32 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 33 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 33 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 34 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 34 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 35 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 35 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 36 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 36 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 37 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 37 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 38 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 38 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 39 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 39 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 40 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 40 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 41 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 41 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 42 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 42 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 43 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 43 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 44 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 44 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 45 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 45 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 46 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 46 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 47 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 47 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 48 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 48 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 49 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 49 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 50 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 50 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 51 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 51 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 52 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 52 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 53 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 53 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 54 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 54 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 55 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 55 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 56 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 56 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 57 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 57 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 58 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 58 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 59 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 59 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 60 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 60 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 61 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 61 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 62 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 62 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 63 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 63 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 64 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 64 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 65 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 65 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 66 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 66 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 67 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 67 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 68 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 68 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 69 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 69 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 70 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 70 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 71 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 71 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 72 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 72 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 73 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 73 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 74 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 74 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 75 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 75 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 76 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 76 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 77 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 77 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 78 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 78 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 79 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 79 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 80 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 80 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 81 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 81 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 82 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 82 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 83 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 83 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 84 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 84 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 85 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 85 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 86 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 86 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 87 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 87 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 88 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 88 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 89 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 89 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 90 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 90 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 91 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 91 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 92 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 92 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 93 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 93 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 94 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 94 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 95 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 95 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 96 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 96 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 97 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 97 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 98 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 98 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 99 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 99 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 100 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 100 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 101 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 101 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 102 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 102 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 103 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 103 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 104 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 104 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 105 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 105 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 106 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 106 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 107 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 107 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 108 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 108 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 109 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 109 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 110 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 110 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 111 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 111 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 112 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 112 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 113 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 113 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 114 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 114 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 115 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 115 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 116 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 116 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 117 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 117 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 118 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 118 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 119 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 119 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of ctx 3 at + 120 from the submit of ctx 2
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
dacwr 120 0x1348 0x0
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of the counted point, read at -2 from the clear
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 200
rdlog 0x1248
wrrd -2 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of the counted point, read at -1 from the clear
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 200
rdlog 0x1248
wrrd -1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of the counted point, read at +0 from the clear
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 200
rdlog 0x1248
wrrd 0 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of the counted point, read at +1 from the clear
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 200
rdlog 0x1248
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of the counted point, read at +2 from the clear
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 200
rdlog 0x1248
wrrd 2 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of the counted point, read at +3 from the clear
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 200
rdlog 0x1248
wrrd 3 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of the counted point, read at +4 from the clear
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 200
rdlog 0x1248
wrrd 4 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of the counted point, read at +5 from the clear
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 200
rdlog 0x1248
wrrd 5 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear of the counted point, read at +6 from the clear
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 200
rdlog 0x1248
wrrd 6 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 1, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 1
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 2, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 2
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 3, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 3
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 4, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 4
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 5, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 5
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 6, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 6
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 7, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 7
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 8, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 8
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 9, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 9
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 10, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 10
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 11, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 11
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 12, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 12
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 13, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 13
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 14, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 14
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 15, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 15
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 16, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 16
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 17, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 17
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 18, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 18
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 19, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 19
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 20, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 20
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 21, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 21
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 22, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 22
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 23, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 23
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 24, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 24
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 25, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 25
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 26, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 26
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 27, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 27
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 28, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 28
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 29, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 29
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 30, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 30
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 31, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 31
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 32, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 32
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 33, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 33
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 34, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 34
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 35, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 35
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 36, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 36
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 37, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 37
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 38, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 38
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 39, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 39
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 40, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 40
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 41, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 41
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 42, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 42
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 43, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 43
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 44, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 44
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 45, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 45
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 46, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 46
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 47, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 47
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 48, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 48
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 49, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 49
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 50, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 50
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 51, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 51
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 52, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 52
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 53, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 53
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 54, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 54
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 55, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 55
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 56, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 56
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 57, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 57
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 58, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 58
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 59, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 59
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 60, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 60
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 61, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 61
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 62, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 62
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 63, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 63
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 64, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 64
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 65, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 65
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 66, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 66
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 67, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 67
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 68, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 68
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 69, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 69
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 70, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 70
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 71, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 71
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 72, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 72
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 73, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 73
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 74, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 74
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 75, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 75
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 76, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 76
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 77, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 77
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 78, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 78
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 79, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 79
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 80, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 80
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 81, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 81
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 82, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 82
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 83, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 83
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 84, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 84
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 85, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 85
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 86, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 86
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 87, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 87
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 88, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 88
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 89, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 89
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 90, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 90
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 91, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 91
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 92, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 92
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 93, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 93
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 94, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 94
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 95, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 95
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 96, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 96
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 97, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 97
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 98, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 98
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 99, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 99
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 100, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 100
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 101, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 101
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 102, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 102
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 103, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 103
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 104, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 104
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 105, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 105
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 106, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 106
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 107, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 107
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 108, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 108
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 109, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 109
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 110, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 110
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 111, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 111
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 112, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 112
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 113, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 113
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 114, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 114
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 115, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 115
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 116, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 116
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 117, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 117
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 118, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 118
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 119, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 119
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348

# clear after a wait of 120, read in the cycle in which it acts
wr 0x1248 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 1 0x121c 0x40
wait 120
wrrd 1 0x1248 0x0 0x1248
wait 100
wr 0x1234 0x00000001                         # abort ctx 2
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x1248
rdlog 0x1348
#@ overmeet 0 2 3
end
