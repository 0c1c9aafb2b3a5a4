[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_verilog -sv -I . ldm_cmd_report.v ldm_cmd_report_mutant.v ldm_cmd_report_miter.sv
prep -top ldm_cmd_report_miter

[files]
ldm_defs.vh
ldm_cmd_report.v
ldm_cmd_report_mutant.v
ldm_cmd_report_miter.sv
