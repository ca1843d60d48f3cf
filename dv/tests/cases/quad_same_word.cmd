ninst 4
# quad_same_word: two instances claim one word in the same cycle
seed 401
timeout 200000
reset
#@ tie 0 1 0 1
fir 0 0 64 0.8 0.04 -0.02
fir 0 1 64 0.3 -0.06 0.03
fir 1 2 64 0.8 0.04 -0.02
fir 1 3 64 0.3 -0.06 0.03
fir 2 4 64 0.8 0.04 -0.02
fir 2 5 64 0.3 -0.06 0.03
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
inst 2
wr 0x000c 0x00000004                         # R = 16
wr 0x0010 0x00000040                         # LAT = 64
wr 0x0014 0x05b05b05                         # guard minimum
wr 0x1020 0x18000000
wr 0x1024 0x00000000
wr 0x1028 0x0000000c
trace dac on
trace adc on

# instance 2 holds 400 MHz with a 40 MHz guard
wr 0x0004 0x00000001                         # enable
wr 0x1000 0x01000400
wr 0x1004 0x00011000
wr 0x1008 0x8e38e38e
wr 0x100c 0x000038e3
wr 0x1010 0x00000000
wr 0x1014 0x00000000
wr 0x1018 0x00010000
wr 0x101c 0x00001000
wait 400

# 380 and 420 MHz wait for it, then both play 100 MHz next
inst 0
wr 0x0004 0x00000001                         # enable
wr 0x1000 0x01000100
wr 0x1004 0x00022345
wr 0x1008 0x60b60b61
wr 0x100c 0x0000360b
wr 0x1010 0xe38e38e4
wr 0x1014 0x00000e38
wr 0x1018 0x00001000
wr 0x101c 0x00000100
inst 1
wr 0x0004 0x00000001                         # enable
wr 0x1000 0x01000200
wr 0x1004 0x00022345
wr 0x1008 0xbbbbbbbc
wr 0x100c 0x00003bbb
wr 0x1010 0xe38e38e4
wr 0x1014 0x00000e38
wr 0x1018 0x00001000
wr 0x101c 0x00000100
waitrec 2 0 1 100000
waitrec 0 0 2 20000
waitrec 1 0 2 20000
trace adc off
trace dac off
inst 0
rdlog 0x1040
rdlog 0x1044
rdlog 0x1048
rdlog 0x102c
inst 1
rdlog 0x1040
rdlog 0x1044
rdlog 0x1048
rdlog 0x102c
inst 2
rdlog 0x1040
rdlog 0x1044
rdlog 0x1048
rdlog 0x102c
end
