# sig_ident_alone: context 3 alone, reference run for sig_ident_mix
seed 19
timeout 200000
reset
wr 0x000c 0x00000004                         # R = 16
wr 0x0010 0x00000040                         # LAT = 64
fir 0 0 64 0.8 0.1 -0.05
fir 0 1 64 0.3 -0.1 0.05
fir 0 3 64 0.02 0.01
fir 0 5 64 0.006
fir 0 7 64 0.002 -0.001
wr 0x1320 0x13000000
wr 0x1324 0x00000000
wr 0x1328 0x0000000c
wr 0x0004 0x00000001                         # enable
wr 0x1300 0x03000100
wr 0x1304 0x00144000
wr 0x1308 0x16c16c17
wr 0x130c 0x0000016c
wr 0x1310 0x38e38e39
wr 0x1314 0x0000638e
wr 0x1318 0x00000400
wr 0x131c 0x00000100
waitrec 0 3 20 100000
rdlog 0x1340
rdlog 0x1344
rdlog 0x1348
rdlog 0x132c
end
