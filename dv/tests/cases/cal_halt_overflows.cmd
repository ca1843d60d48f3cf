# cal_halt_overflows: a record write error halts a context whose ring has room
seed 309
timeout 200000
reset
wr 0x000c 0x00000004                         # R = 16
wr 0x0010 0x00000040                         # LAT = 64
noise 0.5
fir 0 0 64 0.8 0.06 -0.02
fir 0 1 64 0.3 -0.11 0.05 0.02
fir 0 3 64 0.05 0.012 -0.004
fir 0 5 64 0.02 -0.005
fir 0 7 64 0.008 0.003
wr 0x1020 0x10000000
wr 0x1024 0x00000000
wr 0x1028 0x0000000c
wr 0x0004 0x00000001                         # enable
axierr wr 0x10000080 0x100000c0              # record 2 fails
wr 0x1000 0x01000100
wr 0x1004 0x000a0000
wr 0x1008 0x71c71c72
wr 0x100c 0x0000071c
wr 0x1010 0xaaaaaaab
wr 0x1014 0x00006aaa
wr 0x1018 0x00000400
wr 0x101c 0x00000100
poll 0x1038 0x10 0x11 50000                  # halted, sweep discarded
rd 0x1038 0x0e00 0xff00                      # error code 14
wait 2000
rd 0x102c 0x2                                # head at the failed record
rd 0x1048 0x0                                # the ring never filled
rdlog 0x1040
rdlog 0x1044
rdlog 0x1048
rdlog 0x102c
end
