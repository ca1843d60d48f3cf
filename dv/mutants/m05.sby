# ============================================================================
# m05.sby
# Equivalence of mutant m05 in tnx_dds_ctrl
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
read_slang tnx_dds_ctrl.v tnx_dds_ctrl_mutant.v dds_ctrl_miter.sv --top tnx_dds_ctrl_miter -G MUTANT=5
prep -top tnx_dds_ctrl_miter

[files]
rtl/tnx_defs.vh
rtl/tnx_dds_ctrl.v
dv/mutants/dds_ctrl_miter.sv

[file mutate.sh]
# Reset value of pend_age_reg, 0 becomes 1
sed -e 's/^module tnx_dds_ctrl /module tnx_dds_ctrl_mutant /' \
    -e "/if (!rst_n) begin/,/end else/ s/pend_age_reg   <= 2'd0;/pend_age_reg   <= 2'd1;/" \
    tnx_dds_ctrl.v > tnx_dds_ctrl_mutant.v
diff tnx_dds_ctrl.v tnx_dds_ctrl_mutant.v | grep '^>' > mutant.diff
grep -c . mutant.diff | grep -qx 2 &&
    grep -q "^> module tnx_dds_ctrl_mutant " mutant.diff &&
    grep -q "^> *pend_age_reg   <= 2'd1;$" mutant.diff
