ninst 4
# quad_iso_base_steady: isolation reference, neighbour idle
seed 407
timeout 600000
reset

# NEXT of pair 1 at -60 dB against a -1 dBFS incident, neighbour near full scale on stream 3
noise 0.5
fir 0 0 64 0.891033
fir 0 1 64 0.316151
fir 0 3 64 0.000891033
fir 1 2 64 0.501065
fir 1 3 64 0.84119
wr 0x000c 0x00000004                         # R = 16
wr 0x0010 0x00000040                         # LAT = 64
wr 0x1020 0x10000000
wr 0x1024 0x00000000
wr 0x1028 0x0000000c
inst 1
wr 0x000c 0x00000004                         # R = 16
wr 0x0010 0x00000040                         # LAT = 64
wr 0x1020 0x14000000
wr 0x1024 0x00000000
wr 0x1028 0x0000000c
trace dac on

# steady neighbour 8 bins away, on before the first and after the last capture
wr 0x0004 0x00000000                         # disable
wr 0x1000 0x01000200
wr 0x1004 0x00013000
wr 0x1008 0xc16c16c1
wr 0x100c 0x00002c1e
wr 0x1010 0x00000000
wr 0x1014 0x00000000
wr 0x1018 0x00100000
wr 0x101c 0x00010000
wait 2000
inst 0
wr 0x0004 0x00000001                         # enable
wr 0x1000 0x01000201
wr 0x1004 0x00041357
wr 0x1008 0xc16c16c1
wr 0x100c 0x00002c16
wr 0x1010 0xc16c16c1
wr 0x1014 0x00002c16
wr 0x1018 0x00010000
wr 0x101c 0x00000800
waitrec 0 0 4 300000
inst 1
rdlog 0x1038
wr 0x1034 0x00000001                         # abort ctx 0
rdlog 0x1038
poll 0x1038 0x0 0xf 20000                    # ctx 0 idle
trace dac off
inst 0
rdlog 0x1040
rdlog 0x1044
rdlog 0x1048
rdlog 0x102c
end
