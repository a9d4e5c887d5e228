// ============================================================================
// pa_cover_decomp.sv : cover points of the tile decoder
// ============================================================================

module pa_cover_decomp
  import pa_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       head_pop,
    input logic       head_fail,
    input tile_mode_e head_mode
);

  // ==========================================================================
  // Mode of the last decoded tile
  // ==========================================================================
  // Failed tiles decode as the fallback color whatever their mode, so they
  // break the sequence.
  logic       decoded;
  logic       last_valid;
  tile_mode_e last_mode;

  assign decoded = head_pop && !head_fail;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      last_valid <= 1'b0;
      last_mode  <= MODE_CONST;
    end else if (head_pop) begin
      last_valid <= !head_fail;
      last_mode  <= head_mode;
    end
  end

  function automatic logic pair(logic take, logic valid, tile_mode_e first, tile_mode_e second,
                                tile_mode_e want_first, tile_mode_e want_second);
    return take && valid && first == want_first && second == want_second;
  endfunction

  // ==========================================================================
  // Mode pairs
  // ==========================================================================
  c_const_then_const :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair(decoded, last_valid, last_mode, head_mode, MODE_CONST, MODE_CONST));

  c_const_then_bpr :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair(decoded, last_valid, last_mode, head_mode, MODE_CONST, MODE_BPR));

  c_const_then_raw :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair(decoded, last_valid, last_mode, head_mode, MODE_CONST, MODE_RAW));

  c_bpr_then_const :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair(decoded, last_valid, last_mode, head_mode, MODE_BPR, MODE_CONST));

  c_bpr_then_bpr :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair(decoded, last_valid, last_mode, head_mode, MODE_BPR, MODE_BPR));

  c_bpr_then_raw :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair(decoded, last_valid, last_mode, head_mode, MODE_BPR, MODE_RAW));

  c_raw_then_const :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair(decoded, last_valid, last_mode, head_mode, MODE_RAW, MODE_CONST));

  c_raw_then_bpr :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair(decoded, last_valid, last_mode, head_mode, MODE_RAW, MODE_BPR));

  c_raw_then_raw :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair(decoded, last_valid, last_mode, head_mode, MODE_RAW, MODE_RAW));

endmodule
