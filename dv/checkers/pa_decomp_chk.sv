// ============================================================================
// pa_decomp_chk.sv : decoder completion order checks
// ============================================================================

module pa_decomp_chk
  import pa_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                flush,
    input logic                abort,
    input logic                wr_valid,
    input logic [  SLOT_W-1:0] wr_slot,
    input logic                done_valid,
    input logic [TICKET_W-1:0] done_ticket,
    input logic [  SLOT_W-1:0] done_slot,
    input logic                head_valid,
    input logic                head_pop,
    input logic                rd_en,
    input logic [         1:0] buf_busy,
    input logic [         3:0] landed0,
    input logic [         3:0] landed1,
    input logic                land_valid,
    input logic                land_sel
);

  logic [TICKET_W-1:0] next_ticket;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      next_ticket <= '0;
    end else if (done_valid) begin
      next_ticket <= next_ticket + 1'b1;
    end
  end

  // ==========================================================================
  // Completion
  // ==========================================================================
  a_ticket_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> done_ticket == next_ticket)
  else $error("pa_decomp: completed ticket %0d, expected %0d", done_ticket, next_ticket);

  a_done_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || flush || abort) done_valid |-> $past(
      wr_valid
  ) && done_slot == $past(
      wr_slot
  ))
  else $error("pa_decomp: completion without its store write");

  a_write_completes :
  assert property (@(posedge clk) disable iff (!rst_n || flush || abort) wr_valid |=> done_valid)
  else $error("pa_decomp: store write without completion");

  // ==========================================================================
  // Ring reads and buffers
  // ==========================================================================
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid)
  else $error("pa_decomp: pop without a head");

  a_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> head_valid)
  else $error("pa_decomp: beat read without a head");

  a_landed_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      landed0 <= SECTORS_PER_TILE && landed1 <= SECTORS_PER_TILE)
  else $error("pa_decomp: more than 8 beats landed in a buffer");

  a_land_busy :
  assert property (@(posedge clk) disable iff (!rst_n || flush || abort)
      land_valid |-> buf_busy[land_sel])
  else $error("pa_decomp: beat landed in an idle buffer");

endmodule
