# Receive FIFO order and restart, bounded
[tasks]
proof
witness
deep
deep_witness

[options]
proof: mode bmc
proof: depth 60
witness: mode bmc
witness: depth 60
witness: expect fail
deep: mode bmc
deep: depth 74
deep_witness: mode bmc
deep_witness: depth 74
deep_witness: expect fail
multiclock on

[engines]
proof: abc bmc3
witness: abc bmc3 -S 50
deep: abc bmc3
deep_witness: abc bmc3 -S 66

[script]
proof: read_slang -DFORMAL --top zt_cdc_fifo_fv zt_sync.sv zt_cdc_fifo.sv zt_cdc_fifo_fv.sv
witness: read_slang -DFORMAL -DFORMAL_WITNESS --top zt_cdc_fifo_fv zt_sync.sv zt_cdc_fifo.sv zt_cdc_fifo_fv.sv
deep: read_slang -DFORMAL --top zt_cdc_fifo_fv zt_sync.sv zt_cdc_fifo.sv zt_cdc_fifo_fv.sv
deep_witness: read_slang -DFORMAL -DFORMAL_WITNESS_DEEP --top zt_cdc_fifo_fv zt_sync.sv zt_cdc_fifo.sv zt_cdc_fifo_fv.sv
prep -top zt_cdc_fifo_fv
witness: chformal -assert -remove */a_*
deep_witness: chformal -assert -remove */a_*

[files]
../../rtl/common/zt_sync.sv
../../rtl/common/zt_cdc_fifo.sv
zt_cdc_fifo_fv.sv
