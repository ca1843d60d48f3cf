ninst 4
# quad_dr8_continuous: a single-context instance against a continuous neighbour
seed 404
timeout 400000
reset
#@ passover 0 0 1
#@ passover 1 0 1
fir 0 0 64 0.8 0.04 -0.02
fir 0 1 64 0.3 -0.06 0.03
fir 1 2 64 0.8 0.04 -0.02
fir 1 3 64 0.3 -0.06 0.03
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

# instance 1 monitors 600 MHz without a gap
wr 0x0004 0x00000001                         # enable
wr 0x1000 0x01000200
wr 0x1004 0x00280100
wr 0x1008 0x55555555
wr 0x100c 0x00005555
wr 0x1010 0x55555555
wr 0x1014 0x00005555
wr 0x1018 0x00000400
wr 0x101c 0x00000100
wait 600

# instance 0 has one context 2 bins away
inst 0
wr 0x0004 0x00000001                         # enable
wr 0x1000 0x01000100
wr 0x1004 0x000c0200
wr 0x1008 0x55555555
wr 0x100c 0x000055d5
wr 0x1010 0x55555555
wr 0x1014 0x000055d5
wr 0x1018 0x00000400
wr 0x101c 0x00000100
waitrec 0 0 12 200000
waitrec 1 0 40 200000
trace dac off
rdlog 0x1040
rdlog 0x1044
rdlog 0x1048
rdlog 0x102c
inst 1
rdlog 0x1040
rdlog 0x1044
rdlog 0x1048
rdlog 0x102c
end
