# ============================================================================
# m52.sby
# Equivalence of mutant m52 in tnx_sched_scan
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
read_slang tnx_sched_tone_cmp.v tnx_sched_scan.v tnx_sched_scan_mutant.v m52_miter.sv --top tnx_m52_miter
prep -top tnx_m52_miter

[files]
rtl/tnx_defs.vh
rtl/tnx_sched_tone_cmp.v
rtl/tnx_sched_scan.v
dv/mutants/m52_miter.sv

[file mutate.sh]
# Reset value of cmp_clm_valid_reg, all zero becomes 1
sed -e 's/^module tnx_sched_scan /module tnx_sched_scan_mutant /' \
    -e "s/cmp_clm_valid_reg <= {IN{1'b0}};/cmp_clm_valid_reg <= 1'b1;/" \
    tnx_sched_scan.v > tnx_sched_scan_mutant.v
diff tnx_sched_scan.v tnx_sched_scan_mutant.v | grep '^>' > mutant.diff
grep -c . mutant.diff | grep -qx 2 &&
    grep -q "^> module tnx_sched_scan_mutant " mutant.diff &&
    grep -q "^> *cmp_clm_valid_reg <= 1'b1;$" mutant.diff
