# sig_demod_70dbfs_incident: top-level accuracy against NumPy, incident at -70 dBFS
seed 18
timeout 300000
reset
wr 0x000c 0x00000004                         # R = 16
wr 0x0010 0x00000040                         # LAT = 64
noise 1.0
fir 0 0 64 0.000316151
fir 0 1 64 0.000316151
fir 0 3 64 0.000501065
fir 0 5 64 0.000999756
fir 0 7 64 0.00316151
wr 0x1020 0x10000000
wr 0x1024 0x00000000
wr 0x1028 0x0000000c
trace dac on
trace adc on
wr 0x0004 0x00000001                         # enable
wr 0x1000 0x01000100
wr 0x1004 0x00103c00
wr 0x1008 0xd159e26b
wr 0x100c 0x00000048
wr 0x1010 0xe26af37c
wr 0x1014 0x00007159
wr 0x1018 0x00001000
wr 0x101c 0x00000100
waitrec 0 0 16 100000
trace adc off
trace dac off
rdlog 0x1040
rdlog 0x1044
rdlog 0x1048
rdlog 0x102c
end
