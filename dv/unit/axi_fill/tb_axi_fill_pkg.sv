// ============================================================================
// tb_axi_fill_pkg.sv : memory pattern and error rule of the AXI model
// ============================================================================

package tb_axi_fill_pkg;
  import pa_pkg::*;

  // Row clients read a fixed pattern and see an error on about one beat in
  // 24, both derived from the beat address alone.
  function automatic logic [AXI_DATA_W-1:0] row_pattern(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] data;
    logic [          31:0] seed;
    seed = 32'(addr >> 5) * 32'h9E37_79B9 + 32'h7F4A_7C15;
    for (int w = 0; w < AXI_DATA_W / 32; w++) begin
      seed = seed ^ (seed << 13);
      seed = seed ^ (seed >> 17);
      seed = seed ^ (seed << 5);
      data[w*32+:32] = seed;
    end
    return data;
  endfunction

  function automatic logic [1:0] row_resp(input logic [AXI_ADDR_W-1:0] addr);
    logic [31:0] hash;
    hash = 32'(addr >> 5) * 32'h85EB_CA6B;
    if (hash[31:27] == 5'd0 && hash[26:24] < 3'd6) begin
      return hash[23] ? AXI_DECERR : AXI_SLVERR;
    end
    return hash[22] ? AXI_EXOKAY : AXI_OKAY;
  endfunction

endpackage
