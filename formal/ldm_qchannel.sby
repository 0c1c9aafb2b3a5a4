[tasks]
qchannel prove
reach cover
qchannel_lb prove lb
reach_lb cover lb

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
~lb: read_slang -I . --top ldm_qchannel_fv ldm_sync.v ldm_clk_gate_fv.v ldm_fifo.v ldm_cmd_check.v ldm_cmd_fence.v ldm_cmd_fetch.v ldm_cmd_report.v ldm_cmd.v ldm_pwr.v ldm_qchannel_fv.sv
lb: read_slang -I . -G BUS_W=64 --top ldm_qchannel_fv ldm_sync.v ldm_clk_gate_fv.v ldm_fifo.v ldm_cmd_check.v ldm_cmd_fence.v ldm_cmd_fetch.v ldm_cmd_report.v ldm_cmd.v ldm_pwr.v ldm_qchannel_fv.sv
prep -top ldm_qchannel_fv
flatten
setundef -undriven -anyseq
memory_map -formal
opt -fast
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
../rtl/include/ldm_defs.vh
../rtl/include/ldm_desc.vh
../rtl/wrap/ldm_sync.v
../rtl/wrap/ldm_fifo.v
ldm_clk_gate_fv.v
../rtl/core/ldm_cmd_check.v
../rtl/core/ldm_cmd_fence.v
../rtl/core/ldm_cmd_fetch.v
../rtl/core/ldm_cmd_report.v
../rtl/core/ldm_cmd.v
../rtl/core/ldm_pwr.v
ldm_qchannel_fv.sv
