sfx_pkg.sv
sfx_cfg_if.sv
sfx_req_arb_if.sv
sfx_stream_if.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv
sfx_ram_1r1w.sv
sfx_addr_decode.sv
sfx_fabric_credit_return.sv
sfx_fabric_fifo.sv
sfx_fabric_ram_fifo.sv
sfx_fabric_req_queues.sv
sfx_fabric_egress.sv
sfx_fabric_port.sv
sfx_fabric_port_fv.sv
