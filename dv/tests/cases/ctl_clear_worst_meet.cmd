# ctl_clear_worst_meet: WORST_MARGIN clears taken beside the margin update of a point
seed 79
timeout 900000
reset
wr 0x000c 0x00000004                         # R = 16
wr 0x0010 0x00000040                         # LAT = 64
fir 0 0 64 0.8 0.05 -0.02
fir 0 1 64 0.3 -0.06 0.02

# identity terms over the whole band and a flat limit line
mem 0x6000000 00000020000000000000002000000000
mem 0x6000010 00000032000040000000003200004000
mem 0x6000020 00000032000040000000003200004000
mem 0x6000030 00000000000000000000003200004000
mem 0x6000040 00000020000000000000002000000000
mem 0x6000050 00000032000040000000003200004000
mem 0x6000060 00000032000040000000003200004000
mem 0x6000070 00000000000000000000003200004000
mem 0x7000000 00000800000008000000080000000800
mem 0x7000010 00000800000008000000080000000800
mem 0x7000020 00000800000008000000080000000800
mem 0x7000030 00000800000008000000080000000800
mem 0x7000040 00000800000008000000080000000800
mem 0x7000050 00000800000008000000080000000800
mem 0x7000060 00000800000008000000080000000800
mem 0x7000070 00000800000008000000080000000800
mem 0x7000080 00000800000008000000080000000800
mem 0x7000090 00000800000008000000080000000800
mem 0x70000a0 00000800000008000000080000000800
mem 0x70000b0 00000800000008000000080000000800
mem 0x70000c0 00000800000008000000080000000800
mem 0x70000d0 00000800000008000000080000000800
mem 0x70000e0 00000800000008000000080000000800
mem 0x70000f0 00000800000008000000080000000800
mem 0x7000100 00000800000008000000080000000800
mem 0x7000110 00000800000008000000080000000800
mem 0x7000120 00000800000008000000080000000800
mem 0x7000130 00000800000008000000080000000800
mem 0x7000140 00000800000008000000080000000800
mem 0x7000150 00000800000008000000080000000800
mem 0x7000160 00000800000008000000080000000800
mem 0x7000170 00000800000008000000080000000800
mem 0x7000180 00000800000008000000080000000800
mem 0x7000190 00000800000008000000080000000800
mem 0x70001a0 00000800000008000000080000000800
mem 0x70001b0 00000800000008000000080000000800
mem 0x70001c0 00000800000008000000080000000800
mem 0x70001d0 00000800000008000000080000000800
mem 0x70001e0 00000800000008000000080000000800
mem 0x70001f0 00000800000008000000080000000800
wr 0x0040 0x06000000
wr 0x0044 0x00000000
wr 0x0048 0x00000000
wr 0x004c 0x00000000
wr 0x0050 0x1c71c71c
wr 0x0054 0x000071c7
wr 0x0058 0x00000002
wr 0x005c 0x00000001                         # load the inactive bank
poll 0x0060 0x0 0x8 100000                   # load finished
wr 0x005c 0x00000002                         # swap banks
wr 0x0080 0x07000000
wr 0x0084 0x00000000
wr 0x0088 0x00000102                         # load limit line 2
poll 0x008c 0x0 0x10000 100000               # limit load finished
wr 0x1020 0x10000000
wr 0x1024 0x00000000
wr 0x1028 0x0000000a
wr 0x0004 0x00000001                         # enable
wr 0x1000 0x01024100
wr 0x1004 0x00010000
wr 0x1008 0x11111111
wr 0x100c 0x00001111
wr 0x1010 0x11111111
wr 0x1014 0x00001111
wr 0x1018 0x00000100

# reads that find the cycle of the margin update, and of a clear
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 175 0x104c
waitrec 0 0 1 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wrrd -2 0x104c 0x0 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 176 0x104c
waitrec 0 0 2 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wrrd -1 0x104c 0x0 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 177 0x104c
waitrec 0 0 3 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wrrd 0 0x104c 0x0 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 178 0x104c
waitrec 0 0 4 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wrrd 1 0x104c 0x0 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 179 0x104c
waitrec 0 0 5 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wrrd 2 0x104c 0x0 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 180 0x104c
waitrec 0 0 6 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wrrd 3 0x104c 0x0 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 181 0x104c
waitrec 0 0 7 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wrrd 4 0x104c 0x0 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 182 0x104c
waitrec 0 0 8 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wrrd 5 0x104c 0x0 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 183 0x104c
waitrec 0 0 9 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wrrd 6 0x104c 0x0 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 184 0x104c
waitrec 0 0 10 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 185 0x104c
waitrec 0 0 11 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 186 0x104c
waitrec 0 0 12 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 187 0x104c
waitrec 0 0 13 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 188 0x104c
waitrec 0 0 14 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 189 0x104c
waitrec 0 0 15 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 190 0x104c
waitrec 0 0 16 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 191 0x104c
waitrec 0 0 17 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 192 0x104c
waitrec 0 0 18 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 193 0x104c
waitrec 0 0 19 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 194 0x104c
waitrec 0 0 20 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 195 0x104c
waitrec 0 0 21 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 196 0x104c
waitrec 0 0 22 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 197 0x104c
waitrec 0 0 23 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 198 0x104c
waitrec 0 0 24 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 199 0x104c
waitrec 0 0 25 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 200 0x104c
waitrec 0 0 26 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 201 0x104c
waitrec 0 0 27 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 202 0x104c
waitrec 0 0 28 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 203 0x104c
waitrec 0 0 29 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 204 0x104c
waitrec 0 0 30 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 205 0x104c
waitrec 0 0 31 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 206 0x104c
waitrec 0 0 32 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 207 0x104c
waitrec 0 0 33 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 208 0x104c
waitrec 0 0 34 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 209 0x104c
waitrec 0 0 35 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 210 0x104c
waitrec 0 0 36 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 211 0x104c
waitrec 0 0 37 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 212 0x104c
waitrec 0 0 38 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 213 0x104c
waitrec 0 0 39 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 214 0x104c
waitrec 0 0 40 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 215 0x104c
waitrec 0 0 41 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 216 0x104c
waitrec 0 0 42 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 217 0x104c
waitrec 0 0 43 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 218 0x104c
waitrec 0 0 44 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 219 0x104c
waitrec 0 0 45 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 220 0x104c
waitrec 0 0 46 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 221 0x104c
waitrec 0 0 47 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 222 0x104c
waitrec 0 0 48 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 223 0x104c
waitrec 0 0 49 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 224 0x104c
waitrec 0 0 50 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacrd 225 0x104c
waitrec 0 0 51 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c

# clears taken across the margin update
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 175 0x104c 0x0
waitrec 0 0 52 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 176 0x104c 0x0
waitrec 0 0 53 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 177 0x104c 0x0
waitrec 0 0 54 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 178 0x104c 0x0
waitrec 0 0 55 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 179 0x104c 0x0
waitrec 0 0 56 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 180 0x104c 0x0
waitrec 0 0 57 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 181 0x104c 0x0
waitrec 0 0 58 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 182 0x104c 0x0
waitrec 0 0 59 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 183 0x104c 0x0
waitrec 0 0 60 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 184 0x104c 0x0
waitrec 0 0 61 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 185 0x104c 0x0
waitrec 0 0 62 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 186 0x104c 0x0
waitrec 0 0 63 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 187 0x104c 0x0
waitrec 0 0 64 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 188 0x104c 0x0
waitrec 0 0 65 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 189 0x104c 0x0
waitrec 0 0 66 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 190 0x104c 0x0
waitrec 0 0 67 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 191 0x104c 0x0
waitrec 0 0 68 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 192 0x104c 0x0
waitrec 0 0 69 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 193 0x104c 0x0
waitrec 0 0 70 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 194 0x104c 0x0
waitrec 0 0 71 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 195 0x104c 0x0
waitrec 0 0 72 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 196 0x104c 0x0
waitrec 0 0 73 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 197 0x104c 0x0
waitrec 0 0 74 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 198 0x104c 0x0
waitrec 0 0 75 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 199 0x104c 0x0
waitrec 0 0 76 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 200 0x104c 0x0
waitrec 0 0 77 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 201 0x104c 0x0
waitrec 0 0 78 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 202 0x104c 0x0
waitrec 0 0 79 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 203 0x104c 0x0
waitrec 0 0 80 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 204 0x104c 0x0
waitrec 0 0 81 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 205 0x104c 0x0
waitrec 0 0 82 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 206 0x104c 0x0
waitrec 0 0 83 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 207 0x104c 0x0
waitrec 0 0 84 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 208 0x104c 0x0
waitrec 0 0 85 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 209 0x104c 0x0
waitrec 0 0 86 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 210 0x104c 0x0
waitrec 0 0 87 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 211 0x104c 0x0
waitrec 0 0 88 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 212 0x104c 0x0
waitrec 0 0 89 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 213 0x104c 0x0
waitrec 0 0 90 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 214 0x104c 0x0
waitrec 0 0 91 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 215 0x104c 0x0
waitrec 0 0 92 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 216 0x104c 0x0
waitrec 0 0 93 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 217 0x104c 0x0
waitrec 0 0 94 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 218 0x104c 0x0
waitrec 0 0 95 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 219 0x104c 0x0
waitrec 0 0 96 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 220 0x104c 0x0
waitrec 0 0 97 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 221 0x104c 0x0
waitrec 0 0 98 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 222 0x104c 0x0
waitrec 0 0 99 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 223 0x104c 0x0
waitrec 0 0 100 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 224 0x104c 0x0
waitrec 0 0 101 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
wr 0x104c 0x00000000
wr 0x101c 0x00000040                         # ctx 0: one point
dacwr 225 0x104c 0x0
waitrec 0 0 102 20000
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
wait 20
rdlog 0x104c
#@ worstmeet 0 0
end
