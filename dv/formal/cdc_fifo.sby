[options]
mode bmc
depth 72
multiclock on

[engines]
abc bmc3

[script]
read_slang -DFORMAL --top zt_cdc_fifo_fv zt_sync.sv zt_cdc_fifo.sv zt_cdc_fifo_fv.sv
prep -top zt_cdc_fifo_fv

[files]
../../rtl/common/zt_sync.sv
../../rtl/common/zt_cdc_fifo.sv
zt_cdc_fifo_fv.sv
