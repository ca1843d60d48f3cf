# ============================================================================
# m34.sby
# Equivalence of mutant m34 in tnx_vec_interp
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
read_slang tnx_vec_interp.v tnx_vec_interp_mutant.v tnx_vec_norm.v m34_miter.sv --top tnx_m34_miter
prep -top tnx_m34_miter
# Slope products of both copies, tied again in the miter
select -assert-count 4 t:$mul r:A_WIDTH>=16 %i
cutpoint t:$mul r:A_WIDTH>=16 %i

[files]
rtl/tnx_defs.vh
rtl/tnx_vec_interp.v
rtl/tnx_vec_norm.v
dv/mutants/m34_miter.sv

[file mutate.sh]
# Reset value of position_reg, 0 becomes 1
sed -e 's/^module tnx_vec_interp /module tnx_vec_interp_mutant /' \
    -e "/if (!rst_n) begin/,/end/ s/position_reg <= 2'd0;/position_reg <= 2'd1;/" \
    tnx_vec_interp.v > tnx_vec_interp_mutant.v
diff tnx_vec_interp.v tnx_vec_interp_mutant.v | grep '^>' > mutant.diff
grep -c . mutant.diff | grep -qx 2 &&
    grep -q "^> module tnx_vec_interp_mutant " mutant.diff &&
    grep -q "^> *position_reg <= 2'd1;$" mutant.diff
