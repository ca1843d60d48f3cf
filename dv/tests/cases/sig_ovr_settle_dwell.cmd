# sig_ovr_settle_dwell: ADC overrange during settle, dwell and after the capture
seed 13
timeout 200000
reset
wr 0x000c 0x00000004                         # R = 16
wr 0x0010 0x00000040                         # LAT = 64
noise 0.5
fir 0 0 64 0.8
fir 0 1 64 0.25 0.05
fir 0 3 64 0.05
fir 0 7 64 1.2
wr 0x1020 0x10000000
wr 0x1024 0x00000000
wr 0x1028 0x0000000c
trace dac on
trace adc on
wr 0x0004 0x00000001                         # enable

# settle spans about 2048 cycles, dwell 2048 cycles, LAT 16 cycles
# overrange in settle
wr 0x1000 0x01000100
wr 0x1004 0x00010000
wr 0x1008 0xe38e38e4
wr 0x100c 0x00000e38
wr 0x1010 0x00000000
wr 0x1014 0x00000000
wr 0x1018 0x00002000
wr 0x101c 0x00002000
wait 700
ovr 1 50
ovr 3 1
waitrec 0 0 1 20000
# overrange in dwell
wr 0x1000 0x01000100
wr 0x1004 0x00010000
wr 0x1008 0x38e38e39
wr 0x100c 0x0000238e
wr 0x1010 0x00000000
wr 0x1014 0x00000000
wr 0x1018 0x00002000
wr 0x101c 0x00002000
wait 3000
ovr 1 20
ovr 5 1
waitrec 0 0 2 20000
# overrange after the capture
wr 0x1000 0x01000100
wr 0x1004 0x00010000
wr 0x1008 0x8e38e38e
wr 0x100c 0x000038e3
wr 0x1010 0x00000000
wr 0x1014 0x00000000
wr 0x1018 0x00002000
wr 0x101c 0x00002000
wait 4600
ovr 1 40
waitrec 0 0 3 20000
trace adc off
trace dac off
rdlog 0x1040
rdlog 0x1044
rdlog 0x1048
rdlog 0x102c
end
