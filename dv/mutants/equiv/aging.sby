[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang sfx_pkg.sv sfx_filter_aging_gold.sv sfx_filter_aging_gate.sv sfx_filter_aging_miter.sv --top sfx_filter_aging_miter
prep -top sfx_filter_aging_miter

[files]
sfx_pkg.sv
sfx_filter_aging_gold.sv
sfx_filter_aging_gate.sv
sfx_filter_aging_miter.sv
