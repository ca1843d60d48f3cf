# A record write error with the writer as full as it gets. Every response
# comes 1,500 cycles late, so four bursts are outstanding and the record
# buffer holds eight more behind them when the third record burst counted
# from the command answers DECERR. The head stays at slot 2, at most twelve
# records follow the failed one on the ring, in sequence order, and a ring
# write restarts the context
seed 263
timeout 1500000
axilat 1500 1500

wr 0x1020 0x00100000
wr 0x1028 6
wr 0x0024 0x0000FFFF
wr 0x0004 1

# Context 0: 40 shortest points with interrupt
axierrresp decerr
axierrcount wr 3
wr 0x1000 0x01002100
wr 0x1004 0x00280000
wr 0x1008 0xE38E38E3
wr 0x100C 0x00000E38
wr 0x1010 0xC71C71C7
wr 0x1014 0x00001C71
wr 0x1018 256
wr 0x101C 64
poll 0x1038 0x00000E10 0x0000FF1F 100000
wait 20000
rd 0x102C 2
rdlog 0x1040
rd 0x0020 0x00000100 0x0000FFFF
rd 0x0008 0x00000000 0x00000001

# Restart: five points end normally
axilat 0 10
wr 0x0020 0x0000FFFF
wr 0x1038 0
wr 0x1020 0x00140000
wr 0x1004 0x00050000
wr 0x101C 64
waitrec 0 0 5 100000
poll 0x1038 0x00000000 0x0000FF1F 20000
rd 0x102C 5
rd 0x0020 0x00000001 0x0000FFFF
