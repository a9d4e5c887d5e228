// ============================================================================
// pa_out_fifo_prop_chk.sv : output FIFO frame ownership property
// ============================================================================

module pa_out_fifo_prop_chk
  import pa_pkg::*;
#(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned GEN_W = 2
) (
    input logic                     clk_core,
    input logic                     rst_core_n,
    input logic                     push,
    input logic [$clog2(DEPTH)-1:0] waddr,
    input logic [  FRAME_NUM_W-1:0] wframe,
    input logic                     clk_disp,
    input logic                     rst_disp_n,
    input logic [  FRAME_NUM_W-1:0] frame_num,
    input logic                     ram_read,
    input logic [$clog2(DEPTH)-1:0] raddr,
    input logic                     take_head
);

  // An entry is named by the frame number it was written with and by the
  // number of resets of each domain before it, counted modulo 2^GEN_W.
  typedef struct packed {
    logic [GEN_W-1:0]       core_gen;
    logic [GEN_W-1:0]       disp_gen;
    logic [FRAME_NUM_W-1:0] frame;
  } entry_id_t;

  // ==========================================================================
  // Reset generations
  // ==========================================================================
  // A reset of one domain reaches the other through a two-flop synchronizer
  // and one register, so each side counts the far resets three of its own
  // clocks late.
  localparam int unsigned FarDelay = 3;

  logic [   GEN_W-1:0]            core_gen;
  logic [   GEN_W-1:0]            disp_gen;
  logic [FarDelay-1:0][GEN_W-1:0] core_gen_far;
  logic [FarDelay-1:0][GEN_W-1:0] disp_gen_far;
  logic                           core_in_reset;
  logic                           disp_in_reset;

  always_ff @(posedge clk_core) begin
    core_in_reset <= !rst_core_n;
    if (!rst_core_n && !core_in_reset) begin
      core_gen <= core_gen + 1'b1;
    end
    disp_gen_far <= {disp_gen_far[FarDelay-2:0], disp_gen};
  end

  always_ff @(posedge clk_disp) begin
    disp_in_reset <= !rst_disp_n;
    if (!rst_disp_n && !disp_in_reset) begin
      disp_gen <= disp_gen + 1'b1;
    end
    core_gen_far <= {core_gen_far[FarDelay-2:0], core_gen};
  end

  // ==========================================================================
  // Shadow of the entry names
  // ==========================================================================
  // The shadow is written and read with the addresses and enables of the
  // FIFO RAM, so its head names the entry that the FIFO presents.
  entry_id_t shadow  [DEPTH];
  entry_id_t head_id;
  entry_id_t live_id;

  always_ff @(posedge clk_core) begin
    if (push) begin
      shadow[waddr] <= '{core_gen: core_gen, disp_gen: disp_gen_far[FarDelay-1], frame: wframe};
    end
  end

  always_ff @(posedge clk_disp) begin
    if (ram_read) begin
      head_id <= shadow[raddr];
    end
  end

  assign live_id = '{core_gen: core_gen_far[FarDelay-1], disp_gen: disp_gen, frame: frame_num};

  // ==========================================================================
  // Property
  // ==========================================================================
  // Every entry shown was written in the current frame and after the last
  // reset of either domain, once that reset has reached the display side.
`ifdef FORMAL
  always_comb begin
    if (rst_core_n && rst_disp_n && take_head) begin
      a_head_of_current_frame : assert (head_id == live_id);
    end
  end
`else
  a_head_of_current_frame :
  assert property (@(posedge clk_disp) disable iff (!rst_core_n || !rst_disp_n)
      take_head |-> head_id == live_id)
  else $error("pa_out_fifo: entry %p shown as %p", head_id, live_id);
`endif

endmodule
