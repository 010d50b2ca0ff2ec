[tasks]
credit
reach

[options]
credit: mode bmc
credit: depth 12
reach: mode cover
reach: depth 20

[engines]
smtbmc yices

[script]
read_slang -f fabric_port.f --top sfx_fabric_port_fv
prep -top sfx_fabric_port_fv
memory_map
opt -fast
setundef -zero -init
opt -fast

[files]
fabric_port.f
../../rtl/sfx_pkg.sv
../../rtl/sfx_cfg_if.sv
../../rtl/sfx_req_arb_if.sv
../../rtl/sfx_stream_if.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/sfx_ram_1r1w.sv
../../rtl/sfx_addr_decode.sv
../../rtl/sfx_fabric_credit_return.sv
../../rtl/sfx_fabric_fifo.sv
../../rtl/sfx_fabric_ram_fifo.sv
../../rtl/sfx_fabric_req_queues.sv
../../rtl/sfx_fabric_egress.sv
../../rtl/sfx_fabric_port.sv
sfx_fabric_port_fv.sv
