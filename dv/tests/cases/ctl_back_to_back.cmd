# Back-to-back points of one context at several lengths, DAC trace on, so
# that every gap between a point's last sample and the next start is logged
seed 157
timeout 800000

wr 0x1020 0x00100000
wr 0x1028 8
wr 0x0010 64
trace dac on
wr 0x0004 1

# R 16: shortest points, then lengths that end inside a cycle
wr 0x1000 0x01000100
wr 0x1004 0x00061234
wr 0x1008 0xE38E38E3
wr 0x100C 0x00000E38
wr 0x1010 0xC71C71C7
wr 0x1014 0x00001C71
wr 0x1018 256
wr 0x101C 64
wr 0x1018 257
wr 0x101C 67
wr 0x1018 1001
wr 0x101C 130
wr 0x1018 4099
wr 0x101C 1025
waitrec 0 0 24 200000
poll 0x1038 0x00000000 0x0000000F 20000
poll 0x0008 0x00000000 0x00000001 20000

# R 1024
wr 0x000C 10
wr 0x1018 256
wr 0x101C 1024
wr 0x1018 4097
wr 0x101C 1027
waitrec 0 0 36 200000
poll 0x1038 0x00000000 0x0000000F 20000
trace dac off
