// Address map lookup: home socket of a line.
module sfx_addr_decode
  import sfx_pkg::*;
(
    input  addr_range_t map [ADDR_RANGES],
    input  line_addr_t  addr,
    output logic        hit,
    output socket_t     home
);

  logic [RANGE_ADDR_W-1:0] block;

  assign block = addr[LINE_W-1-:RANGE_ADDR_W];

  always_comb begin
    hit  = 1'b0;
    home = '0;
    for (int r = ADDR_RANGES - 1; r >= 0; r--) begin
      if (map[r].valid && block >= map[r].base && block <= map[r].limit) begin
        hit  = 1'b1;
        home = map[r].home;
      end
    end
  end

endmodule
