ninst 4
# ctl_clear_deferrals_meet: DEFERRALS clears taken beside the deferral of a head point
seed 89
timeout 1200000
reset
fir 0 0 64 0.8 0.04 -0.02
fir 0 1 64 0.3 -0.06 0.03
fir 1 2 64 0.8 0.04 -0.02
fir 1 3 64 0.3 -0.06 0.03
wr 0x000c 0x00000004                         # R = 16
wr 0x0010 0x00000040                         # LAT = 64
inst 1
wr 0x000c 0x00000004                         # R = 16
wr 0x0010 0x00000040                         # LAT = 64
inst 0
wr 0x1120 0x10100000
wr 0x1124 0x00000000
wr 0x1128 0x0000000a
wr 0x1220 0x10200000
wr 0x1224 0x00000000
wr 0x1228 0x0000000a
inst 1
wr 0x1020 0x14000000
wr 0x1024 0x00000000
wr 0x1028 0x00000004
trace dac on
inst 0
wr 0x0004 0x00000001                         # enable
inst 1
wr 0x0004 0x00000001                         # enable

# instance 1 holds 400 MHz for the whole case
wr 0x1000 0x01000200
wr 0x1004 0x00010000
wr 0x1008 0x8e38e38e
wr 0x100c 0x000038e3
wr 0x1010 0x00000000
wr 0x1014 0x00000000
wr 0x1018 0x00100000
wr 0x101c 0x00100000
waitdac 1 0x38e38e38e38e 0 100 20000

# staging of the deferred and the played sweeps
inst 0
wr 0x1100 0x04000100
wr 0x1104 0x00010000
wr 0x1108 0x9999999a
wr 0x110c 0x00003999
wr 0x1110 0x9999999a
wr 0x1114 0x00003999
wr 0x1118 0x00000200
wr 0x1200 0x01000100
wr 0x1204 0x00020000
wr 0x1208 0xe38e38e4
wr 0x120c 0x00000e38
wr 0x1210 0xfa4fa4fa
wr 0x1214 0x00000fa4
wr 0x1218 0x00000400

# read at + 216 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 216 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 2 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 217 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 217 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 4 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 218 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 218 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 6 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 219 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 219 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 8 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 220 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 220 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 10 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 221 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 221 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 12 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 222 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 222 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 14 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 223 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 223 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 16 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 224 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 224 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 18 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 225 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 225 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 20 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 226 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 226 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 22 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 227 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 227 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 24 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 228 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 228 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 26 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 229 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 229 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 28 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 230 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 230 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 30 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 231 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 231 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 32 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 232 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 232 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 34 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 233 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 233 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 36 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 234 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 234 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 38 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 235 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 235 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 40 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 236 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 236 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 42 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 237 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 237 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 44 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 238 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 238 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 46 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 239 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 239 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 48 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 240 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 240 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 50 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 241 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 241 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 52 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 242 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 242 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 54 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 243 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 243 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 56 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 244 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 244 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 58 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 245 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 245 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 60 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 246 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 246 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 62 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 247 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 247 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 64 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 248 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 248 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 66 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 249 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 249 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 68 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 250 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 250 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 70 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 251 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 251 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 72 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 252 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 252 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 74 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 253 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 253 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 76 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 254 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 254 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 78 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 255 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 255 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 80 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 256 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 256 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 82 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 257 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 257 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 84 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 258 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 258 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 86 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 259 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 259 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 88 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 260 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 260 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 90 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 261 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 261 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 92 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 262 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 262 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 94 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 263 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 263 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 96 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 264 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 264 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 98 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 265 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 265 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 100 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 266 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 266 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 102 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 267 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 267 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 104 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 268 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 268 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 106 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 269 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 269 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 108 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 270 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 270 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 110 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 271 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 271 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 112 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 272 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 272 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 114 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 273 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 273 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 116 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 274 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 274 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 118 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 275 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 275 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 120 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 276 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 276 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 122 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 277 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 277 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 124 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 278 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 278 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 126 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 279 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 279 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 128 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 280 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 280 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 130 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 281 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 281 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 132 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 282 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 282 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 134 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 283 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 283 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 136 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 284 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 284 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 138 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 285 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 285 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 140 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 286 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 286 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 142 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 287 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 287 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 144 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 288 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 288 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 146 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 289 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 289 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 148 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 290 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 290 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 150 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 291 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 291 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 152 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 292 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 292 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 154 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 293 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 293 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 156 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 294 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 294 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 158 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 295 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 295 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 160 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# read at + 296 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacrd 296 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 162 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 216 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 216 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 164 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 217 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 217 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 166 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 218 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 218 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 168 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 219 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 219 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 170 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 220 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 220 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 172 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 221 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 221 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 174 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 222 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 222 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 176 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 223 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 223 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 178 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 224 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 224 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 180 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 225 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 225 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 182 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 226 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 226 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 184 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 227 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 227 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 186 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 228 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 228 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 188 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 229 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 229 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 190 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 230 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 230 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 192 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 231 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 231 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 194 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 232 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 232 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 196 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 233 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 233 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 198 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 234 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 234 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 200 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 235 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 235 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 202 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 236 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 236 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 204 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 237 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 237 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 206 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 238 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 238 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 208 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 239 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 239 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 210 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 240 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 240 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 212 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 241 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 241 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 214 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 242 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 242 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 216 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 243 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 243 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 218 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 244 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 244 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 220 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 245 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 245 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 222 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 246 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 246 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 224 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 247 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 247 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 226 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 248 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 248 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 228 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 249 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 249 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 230 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 250 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 250 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 232 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 251 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 251 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 234 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 252 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 252 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 236 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 253 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 253 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 238 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 254 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 254 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 240 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 255 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 255 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 242 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 256 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 256 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 244 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 257 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 257 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 246 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 258 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 258 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 248 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 259 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 259 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 250 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 260 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 260 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 252 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 261 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 261 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 254 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 262 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 262 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 256 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 263 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 263 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 258 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 264 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 264 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 260 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 265 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 265 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 262 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 266 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 266 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 264 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 267 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 267 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 266 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 268 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 268 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 268 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 269 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 269 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 270 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 270 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 270 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 272 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 271 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 271 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 274 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 272 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 272 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 276 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 273 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 273 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 278 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 274 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 274 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 280 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 275 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 275 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 282 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 276 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 276 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 284 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 277 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 277 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 286 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 278 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 278 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 288 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 279 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 279 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 290 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 280 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 280 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 292 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 281 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 281 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 294 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 282 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 282 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 296 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 283 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 283 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 298 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 284 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 284 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 300 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 285 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 285 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 302 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 286 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 286 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 304 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 287 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 287 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 306 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 288 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 288 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 308 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 289 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 289 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 310 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 290 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 290 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 312 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 291 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 291 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 314 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 292 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 292 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 316 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 293 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 293 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 318 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 294 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 294 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 320 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 295 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 295 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 322 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1144 at + 296 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 296 0x1144 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 324 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 216 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 216 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 326 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 217 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 217 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 328 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 218 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 218 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 330 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 219 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 219 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 332 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 220 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 220 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 334 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 221 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 221 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 336 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 222 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 222 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 338 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 223 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 223 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 340 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 224 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 224 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 342 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 225 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 225 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 344 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 226 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 226 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 346 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 227 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 227 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 348 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 228 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 228 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 350 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 229 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 229 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 352 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 230 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 230 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 354 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 231 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 231 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 356 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 232 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 232 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 358 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 233 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 233 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 360 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 234 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 234 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 362 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 235 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 235 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 364 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 236 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 236 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 366 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 237 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 237 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 368 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 238 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 238 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 370 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 239 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 239 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 372 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 240 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 240 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 374 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 241 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 241 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 376 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 242 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 242 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 378 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 243 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 243 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 380 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 244 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 244 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 382 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 245 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 245 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 384 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 246 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 246 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 386 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 247 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 247 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 388 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 248 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 248 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 390 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 249 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 249 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 392 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 250 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 250 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 394 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 251 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 251 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 396 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 252 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 252 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 398 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 253 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 253 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 400 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 254 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 254 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 402 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 255 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 255 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 404 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 256 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 256 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 406 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 257 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 257 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 408 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 258 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 258 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 410 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 259 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 259 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 412 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 260 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 260 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 414 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 261 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 261 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 416 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 262 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 262 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 418 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 263 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 263 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 420 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 264 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 264 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 422 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 265 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 265 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 424 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 266 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 266 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 426 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 267 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 267 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 428 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 268 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 268 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 430 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 269 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 269 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 432 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 270 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 270 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 434 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 271 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 271 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 436 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 272 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 272 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 438 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 273 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 273 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 440 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 274 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 274 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 442 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 275 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 275 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 444 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 276 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 276 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 446 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 277 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 277 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 448 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 278 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 278 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 450 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 279 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 279 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 452 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 280 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 280 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 454 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 281 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 281 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 456 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 282 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 282 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 458 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 283 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 283 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 460 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 284 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 284 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 462 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 285 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 285 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 464 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 286 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 286 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 466 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 287 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 287 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 468 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 288 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 288 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 470 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 289 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 289 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 472 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 290 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 290 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 474 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 291 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 291 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 476 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 292 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 292 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 478 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 293 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 293 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 480 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 294 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 294 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 482 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 295 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 295 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 484 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1244 at + 296 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 296 0x1244 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 486 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 216 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 216 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 488 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 217 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 217 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 490 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 218 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 218 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 492 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 219 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 219 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 494 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 220 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 220 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 496 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 221 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 221 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 498 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 222 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 222 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 500 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 223 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 223 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 502 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 224 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 224 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 504 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 225 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 225 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 506 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 226 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 226 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 508 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 227 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 227 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 510 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 228 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 228 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 512 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 229 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 229 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 514 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 230 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 230 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 516 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 231 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 231 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 518 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 232 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 232 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 520 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 233 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 233 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 522 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 234 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 234 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 524 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 235 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 235 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 526 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 236 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 236 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 528 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 237 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 237 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 530 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 238 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 238 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 532 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 239 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 239 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 534 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 240 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 240 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 536 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 241 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 241 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 538 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 242 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 242 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 540 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 243 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 243 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 542 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 244 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 244 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 544 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 245 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 245 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 546 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 246 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 246 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 548 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 247 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 247 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 550 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 248 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 248 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 552 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 249 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 249 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 554 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 250 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 250 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 556 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 251 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 251 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 558 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 252 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 252 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 560 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 253 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 253 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 562 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 254 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 254 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 564 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 255 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 255 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 566 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 256 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 256 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 568 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 257 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 257 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 570 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 258 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 258 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 572 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 259 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 259 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 574 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 260 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 260 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 576 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 261 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 261 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 578 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 262 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 262 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 580 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 263 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 263 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 582 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 264 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 264 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 584 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 265 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 265 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 586 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 266 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 266 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 588 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 267 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 267 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 590 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 268 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 268 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 592 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 269 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 269 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 594 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 270 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 270 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 596 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 271 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 271 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 598 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 272 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 272 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 600 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 273 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 273 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 602 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 274 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 274 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 604 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 275 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 275 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 606 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 276 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 276 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 608 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 277 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 277 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 610 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 278 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 278 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 612 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 279 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 279 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 614 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 280 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 280 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 616 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 281 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 281 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 618 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 282 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 282 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 620 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 283 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 283 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 622 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 284 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 284 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 624 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 285 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 285 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 626 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 286 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 286 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 628 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 287 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 287 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 630 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 288 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 288 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 632 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 289 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 289 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 634 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 290 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 290 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 636 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 291 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 291 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 638 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 292 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 292 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 640 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 293 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 293 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 642 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 294 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 294 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 644 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 295 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 295 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 646 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of 0x1148 at + 296 after the submit of ctx 1
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
dacwr 296 0x1148 0x0
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 648 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of the counted deferral, read at -2 from the clear
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 330
rdlog 0x1144
wrrd -2 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 650 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of the counted deferral, read at -1 from the clear
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 330
rdlog 0x1144
wrrd -1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 652 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of the counted deferral, read at +0 from the clear
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 330
rdlog 0x1144
wrrd 0 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 654 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of the counted deferral, read at +1 from the clear
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 330
rdlog 0x1144
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 656 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of the counted deferral, read at +2 from the clear
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 330
rdlog 0x1144
wrrd 2 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 658 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of the counted deferral, read at +3 from the clear
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 330
rdlog 0x1144
wrrd 3 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 660 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of the counted deferral, read at +4 from the clear
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 330
rdlog 0x1144
wrrd 4 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 662 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of the counted deferral, read at +5 from the clear
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 330
rdlog 0x1144
wrrd 5 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 664 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear of the counted deferral, read at +6 from the clear
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 330
rdlog 0x1144
wrrd 6 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 666 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 215, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 215
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 668 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 216, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 216
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 670 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 217, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 217
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 672 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 218, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 218
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 674 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 219, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 219
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 676 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 220, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 220
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 678 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 221, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 221
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 680 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 222, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 222
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 682 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 223, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 223
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 684 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 224, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 224
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 686 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 225, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 225
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 688 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 226, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 226
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 690 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 227, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 227
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 692 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 228, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 228
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 694 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 229, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 229
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 696 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 230, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 230
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 698 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 231, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 231
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 700 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 232, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 232
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 702 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 233, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 233
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 704 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 234, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 234
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 706 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 235, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 235
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 708 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 236, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 236
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 710 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 237, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 237
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 712 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 238, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 238
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 714 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 239, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 239
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 716 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 240, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 240
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 718 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 241, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 241
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 720 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 242, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 242
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 722 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 243, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 243
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 724 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 244, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 244
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 726 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 245, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 245
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 728 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 246, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 246
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 730 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 247, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 247
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 732 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 248, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 248
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 734 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 249, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 249
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 736 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 250, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 250
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 738 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 251, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 251
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 740 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 252, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 252
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 742 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 253, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 253
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 744 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 254, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 254
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 746 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 255, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 255
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 748 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 256, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 256
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 750 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 257, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 257
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 752 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 258, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 258
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 754 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 259, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 259
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 756 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 260, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 260
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 758 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 261, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 261
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 760 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 262, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 262
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 762 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 263, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 263
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 764 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 264, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 264
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 766 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 265, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 265
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 768 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 266, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 266
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 770 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 267, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 267
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 772 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 268, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 268
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 774 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 269, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 269
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 776 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 270, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 270
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 778 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 271, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 271
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 780 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 272, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 272
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 782 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 273, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 273
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 784 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 274, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 274
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 786 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 275, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 275
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 788 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 276, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 276
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 790 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 277, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 277
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 792 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 278, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 278
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 794 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 279, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 279
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 796 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 280, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 280
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 798 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 281, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 281
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 800 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 282, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 282
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 802 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 283, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 283
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 804 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 284, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 284
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 806 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 285, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 285
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 808 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 286, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 286
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 810 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 287, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 287
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 812 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 288, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 288
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 814 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 289, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 289
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 816 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 290, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 290
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 818 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 291, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 291
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 820 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 292, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 292
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 822 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 293, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 293
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 824 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 294, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 294
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 826 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# clear after a wait of 295, read in the cycle in which it acts
wr 0x1144 0x00000000
wr 0x121c 0x00000040                         # ctx 2: two points
dacwr 1 0x111c 0x40
wait 295
wrrd 1 0x1144 0x0 0x1144
wait 40
wr 0x1134 0x00000001                         # abort ctx 1
waitrec 0 2 828 20000
poll 0x1238 0x0 0xf 20000                    # ctx 2 idle
wait 20
rdlog 0x1144
rdlog 0x1244
rdlog 0x1148

# instance 1 lets go
inst 1
rdlog 0x1038
wr 0x1034 0x00000001                         # abort ctx 0
rdlog 0x1038
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
#@ defermeet 0 1 2
end
