# A list read error behind a full ring. The line of entries 18 and 19 of a
# 20-entry list answers DECERR while the ring of 16 stops the sweep after 15
# records. The sweep must keep running with no error code or bit, however
# early the line was read, until a tail write lets entries 15 to 17 play,
# and then end with code 13 after 18 records. The second time the stalled
# sweep is aborted instead, which ends it with no error code or bit
seed 257
timeout 800000

# List of 20 entries at 0x00200000
mem64 0x00200000 0x000002D82D82D82D
mem64 0x00200008 0x0000081B4E81B4E8
mem64 0x00200010 0x00000D5E6F8091A2
mem64 0x00200018 0x000012A1907F6E5D
mem64 0x00200020 0x000017E4B17E4B17
mem64 0x00200028 0x00001D27D27D27D2
mem64 0x00200030 0x0000226AF37C048D
mem64 0x00200038 0x000027AE147AE147
mem64 0x00200040 0x00002CF13579BE02
mem64 0x00200048 0x0000323456789ABC
mem64 0x00200050 0x0000377777777777
mem64 0x00200058 0x00003CBA98765432
mem64 0x00200060 0x000041FDB97530EC
mem64 0x00200068 0x00004740DA740DA7
mem64 0x00200070 0x00004C83FB72EA61
mem64 0x00200078 0x000051C71C71C71C
mem64 0x00200080 0x0000570A3D70A3D7
mem64 0x00200088 0x00005C4D5E6F8091
mem64 0x00200090 0x000061907F6E5D4C
mem64 0x00200098 0x000066D3A06D3A06

wr 0x1020 0x00100000
wr 0x1028 4
wr 0x0024 0x0000FFFF
wr 0x0004 1
axierrresp decerr
axierr rd 0x00200090 0x002000A0

# Context 0: the list with interrupt, stopped by the full ring
wr 0x1000 0x01003100
wr 0x1004 0x00140000
wr 0x1008 0x00200000
wr 0x100C 0x00000000
wr 0x1018 256
wr 0x101C 64
waitrec 0 0 15 200000
wait 5000
rd 0x1038 0x00000001 0x0000FF1F
rd 0x0020 0x00000000 0x0000FFFF
rd 0x102C 15

# Room for eight more: three entries play, then the error ends the sweep
wr 0x1030 8
waitrec 0 0 18 100000
poll 0x1038 0x00000D00 0x0000FF1F 20000
wait 2000
rd 0x102C 2
rd 0x1040 18
rd 0x0020 0x00000100 0x0000FFFF
wr 0x0020 0x0000FFFF
wr 0x1038 0

# Again on a restarted ring, aborted while stopped
wr 0x1028 4
wr 0x101C 64
waitrec 0 0 15 200000
wait 5000
rd 0x1038 0x00000001 0x0000FF1F
wr 0x1034 1
poll 0x1038 0x00000000 0x0000001F 20000
wait 2000
rd 0x1038 0x00000000 0x0000FF1F
rd 0x0020 0x00000000 0x0000FFFF
rd 0x102C 15
rd 0x1040 33
