# ctl_gap_r16_even: next point start at R 16 with S + D a multiple of 4
# Back-to-back points of one context whose last ramp-down sample falls in
# lane 3, so the next start must come within four cycles of that cycle
# (Interface Specification, section 4.1). DAC trace on.
seed 611
timeout 600000

wr 0x1020 0x00100000
wr 0x1028 8
trace dac on
wr 0x0004 1

# S 64 D 256, S 100 D 4096, S 68 D 1020
wr 0x1000 0x01000100
wr 0x1004 0x00060000
wr 0x1008 0x1C71C71C
wr 0x100C 0x000001C7
wr 0x1010 0x8E38E38E
wr 0x1014 0x000038E3
wr 0x1018 256
wr 0x101C 64
wr 0x1004 0x00054000
wr 0x1018 4096
wr 0x101C 100
wr 0x1004 0x00058000
wr 0x1018 1020
wr 0x101C 68
waitrec 0 0 16 200000
poll 0x1038 0x00000000 0x0000000F 20000
trace dac off
