// ============================================================================
// pa_sampler_chk.sv : ticket wait, bank access and output checks
// ============================================================================

module pa_sampler_chk
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic                                                           discard,
    input logic                                                           issue,
    input logic                                                           ticket_ok,
    input logic                                                           head_valid,
    input quad_rec_t                                                      head,
    input ticket_t                                                        completed,
    input logic       [      NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] bank_en,
    input logic       [CACHE_HALVES-1:0]                                  fill_busy,
    input logic                                                           block,
    input logic                                                           done_valid,
    input ticket_t                                                        done_ticket,
    input logic                                                           out_push,
    input logic                                                           out_room,
    input logic                                                           pix_valid,
    input logic                                                           pix_ready,
    input samp_quad_t                                                     pix_data
);

  // ==========================================================================
  // Tickets
  // ==========================================================================
  a_issue_after_ticket :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> ticket_ok)
  else $error("sampler: record issued before its ticket %0d completed", head.ticket);

  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || discard)
      done_valid |-> done_ticket == completed)
  else $error("sampler: ticket %0d completed while %0d was next", done_ticket, completed);

  // ==========================================================================
  // Banks
  // ==========================================================================
  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_half
    logic read_half;

    always_comb begin
      read_half = 1'b0;
      for (int c = 0; c < NUM_CH; c++) begin
        read_half = read_half || (bank_en[c][h] != '0);
      end
    end

    a_no_read_under_fill :
    assert property (@(posedge clk) disable iff (!rst_n) !(read_half && fill_busy[h]))
    else $error("sampler: bank read of half %0d during a fill write", h);
  end

  a_no_read_when_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) block |-> bank_en == '0)
  else $error("sampler: bank read during a debug read");

  // ==========================================================================
  // Output
  // ==========================================================================
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n || discard) out_push |-> out_room)
  else $error("sampler: output buffer overflow");

  a_pix_held :
  assert property (@(posedge clk) disable iff (!rst_n || discard)
      pix_valid && !pix_ready |=> pix_valid && $stable(
      pix_data
  ))
  else $error("sampler: pixel quad withdrawn or changed before it was taken");

  c_ticket_wait :
  cover property (@(posedge clk) head_valid && !ticket_ok);

endmodule
