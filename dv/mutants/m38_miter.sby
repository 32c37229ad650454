# M38 copy of the rate unit against the original, by bounded model check
[tasks]
differ
drift

[options]
mode bmc
differ: depth 20
drift: depth 50

[engines]
smtbmc bitwuzla

[script]
differ: read_slang -DFORMAL --top zt_tod_rate_miter zt_pkg.sv zt_tod_rate.sv zt_tod_rate_mutant.sv zt_tod_rate_miter.sv
drift: read_slang -DFORMAL -DDRIFT --top zt_tod_rate_miter zt_pkg.sv zt_tod_rate.sv zt_tod_rate_mutant.sv zt_tod_rate_miter.sv
prep -top zt_tod_rate_miter

[files]
@ROOT@/rtl/zt_pkg.sv
@ROOT@/rtl/tod/zt_tod_rate.sv
@COPY@/zt_tod_rate_mutant.sv
@ROOT@/dv/mutants/zt_tod_rate_miter.sv
