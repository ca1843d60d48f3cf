# ============================================================================
# m91.sby
# Equivalence of mutant m91 in tnx_dtf_fetch
# ============================================================================
# Run from the top of the repository. The mutant is made here from the
# product file, and the proof stops unless the edit lands exactly once.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
exec -expect-return 0 -- sh mutate.sh
read_slang tnx_fifo.v tnx_dtf_fetch.v tnx_dtf_fetch_mutant.v m91_miter.sv --top tnx_m91_miter
prep -top tnx_m91_miter

[files]
rtl/tnx_dtf_defs.vh
rtl/tnx_fifo.v
rtl/tnx_dtf_fetch.v
dv/dtf/formal/m91_miter.sv

[file mutate.sh]
# Offset of the first entry, bits 2 to 0 become 1
sed -e 's/^module tnx_dtf_fetch /module tnx_dtf_fetch_mutant /' \
    -e "s/offset_reg    <= {{(OFFSET_W - PRODUCT_W - 3) {1'b0}}, product_reg, 3'd0};/offset_reg    <= {{(OFFSET_W - PRODUCT_W - 3) {1'b0}}, product_reg, 3'd1};/" \
    tnx_dtf_fetch.v > tnx_dtf_fetch_mutant.v
diff tnx_dtf_fetch.v tnx_dtf_fetch_mutant.v | grep '^>' > mutant.diff
grep -c . mutant.diff | grep -qx 2 &&
    grep -q "^> module tnx_dtf_fetch_mutant " mutant.diff &&
    grep -q "^> *offset_reg    <= {{(OFFSET_W - PRODUCT_W - 3) {1'b0}}, product_reg, 3'd1};$" mutant.diff
