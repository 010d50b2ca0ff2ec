package tb_sys_pkg;
  import sfx_pkg::*;

  `include "tb_common.svh"
  `include "tb_ref_model.svh"
  `include "tb_cache_agent.svh"
  `include "tb_home_agent.svh"
  `include "tb_fabric.svh"

  // PHY SETTINGS
  class tb_phy_cfg;
    static int latency = 12;
    static int error_ppm = 0;  // bit errors per million flits
    static logic [3:0] error_kinds = 4'b1111;  // by flit_kind_e
  endclass

  function automatic logic [CRC_W-1:0] tb_crc16(logic [CRC_MSG_W-1:0] message);
    logic [CRC_W-1:0] crc;
    logic feedback;
    crc = CRC_INIT;
    for (int i = CRC_MSG_W - 1; i >= 0; i--) begin
      feedback = crc[CRC_W-1] ^ message[i];
      crc = {crc[CRC_W-2:0], 1'b0};
      if (feedback) crc ^= CRC_POLY;
    end
    return crc;
  endfunction
endpackage
