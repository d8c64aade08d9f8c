# ============================================================================
# fv_rr_arbiter.sby : ingress arbiter grants and fairness, k-induction
# ============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS rbt_rr_arbiter.sv fv_rr_arbiter.sv --top fv_rr_arbiter
prep -top fv_rr_arbiter

[files]
../../rtl/ingress/rbt_rr_arbiter.sv
fv_rr_arbiter.sv
