# Receive FIFO order and restart, bounded
[tasks]
proof
cover
deep
deep_cover

[options]
proof: mode bmc
proof: depth 60
cover: mode cover
cover: depth 60
cover: skip 52
deep: mode bmc
deep: depth 74
deep_cover: mode cover
deep_cover: depth 74
deep_cover: skip 52
multiclock on

[engines]
proof: abc bmc3
deep: abc bmc3
cover: smtbmc yices
deep_cover: smtbmc yices

[script]
proof: read_slang -DFORMAL --top zt_cdc_fifo_fv zt_sync.sv zt_cdc_fifo.sv zt_cdc_fifo_fv.sv
cover: read_slang -DFORMAL --top zt_cdc_fifo_fv zt_sync.sv zt_cdc_fifo.sv zt_cdc_fifo_fv.sv
deep: read_slang -DFORMAL --top zt_cdc_fifo_fv zt_sync.sv zt_cdc_fifo.sv zt_cdc_fifo_fv.sv
deep_cover: read_slang -DFORMAL -DFORMAL_DEEP --top zt_cdc_fifo_fv zt_sync.sv zt_cdc_fifo.sv zt_cdc_fifo_fv.sv
prep -top zt_cdc_fifo_fv

[files]
../../rtl/common/zt_sync.sv
../../rtl/common/zt_cdc_fifo.sv
zt_cdc_fifo_fv.sv
