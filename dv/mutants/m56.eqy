# ============================================================================
# m56.eqy
# Equivalence of mutant m56 in tnx_db_cordic
# ============================================================================
# Run by run.sh inside the mutant copy, where gold/ holds the original file.
# The step angle table is the same in both designs and is read as a black
# box, because eqy strategies refuse partitions that hold a memory.

[gold]
read_verilog -sv -I rtl gold/rtl/tnx_db_cordic.v
read_verilog -lib rtl/tnx_db_atan_rom.v
prep -top tnx_db_cordic

[gate]
read_verilog -sv -I rtl rtl/tnx_db_cordic.v
read_verilog -lib rtl/tnx_db_atan_rom.v
prep -top tnx_db_cordic

[strategy sat]
use sat
depth 5

[collect *]
group *
