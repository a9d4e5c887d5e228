// ============================================================================
// pa_out_fifo_prop_chk.sv : output FIFO frame ownership property
// ============================================================================

module pa_out_fifo_prop_chk
  import pa_pkg::*;
#(
    parameter int unsigned DEPTH   = 512,
    parameter int unsigned GEN_W   = 2,
    parameter int unsigned EPOCH_W = FRAME_NUM_W + 1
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

  localparam int unsigned WrapW = EPOCH_W - FRAME_NUM_W;

  typedef logic [EPOCH_W-1:0] epoch_t;

  // An entry is named by the frame it was written in and by the number of
  // resets of each domain before it, counted modulo 2^GEN_W. The frame is
  // an epoch, the 2-bit frame number extended by a count of its wraps, so
  // an entry four frames old is told apart from one of the current frame.
  typedef struct packed {
    logic [GEN_W-1:0] core_gen;
    logic [GEN_W-1:0] disp_gen;
    epoch_t           epoch;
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
  // Frame epoch
  // ==========================================================================
  // The display's frame number steps by one at every frame start, so a step
  // from all ones to zero is a wrap. A display reset also lands on all ones,
  // and the generations keep the frames on either side of it apart.
  logic   [FRAME_NUM_W-1:0] frame_prev;
  logic   [      WrapW-1:0] wraps;
  logic                     wrap_now;
  epoch_t                   live_epoch;

  assign wrap_now   = frame_prev == '1 && frame_num == '0;
  assign live_epoch = {wraps + WrapW'(wrap_now), frame_num};

  always_ff @(posedge clk_disp) begin
    frame_prev <= frame_num;
    wraps      <= wraps + WrapW'(wrap_now);
  end

  // A written number names the latest frame that carried it. The producer
  // is never four frames behind the display, so only an entry that ages in
  // the FIFO can alias.
  logic   [FRAME_NUM_W-1:0] write_age;
  epoch_t                   write_epoch;

  assign write_age   = frame_num - wframe;
  assign write_epoch = live_epoch - epoch_t'(write_age);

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
      shadow[waddr] <= '{
          core_gen: core_gen,
          disp_gen: disp_gen_far[FarDelay-1],
          epoch: write_epoch
      };
    end
  end

  always_ff @(posedge clk_disp) begin
    if (ram_read) begin
      head_id <= shadow[raddr];
    end
  end

  assign live_id = '{core_gen: core_gen_far[FarDelay-1], disp_gen: disp_gen, epoch: live_epoch};

  // ==========================================================================
  // Property
  // ==========================================================================
  // Every entry shown was written in the current frame, not one whose number
  // has come round, and after the last reset of either domain, once that
  // reset has reached the display side. The proof lets frames be as short
  // as one clock, which brings numbers round inside the crossing, so its
  // form compares the 2-bit number. The formal harness checks the epoch
  // itself where it bounds the frame length.
`ifdef FORMAL
  logic shown_current;

  assign shown_current = head_id.core_gen == live_id.core_gen &&
                         head_id.disp_gen == live_id.disp_gen &&
                         head_id.epoch[FRAME_NUM_W-1:0] == frame_num;

  always_comb begin
    if (rst_core_n && rst_disp_n && take_head) begin
      a_head_of_current_frame : assert (shown_current);
    end
  end
`else
  a_head_of_current_frame :
  assert property (@(posedge clk_disp) disable iff (!rst_core_n || !rst_disp_n)
      take_head |-> head_id == live_id)
  else
    $error(
        "pa_out_fifo: entry of epoch %0d (resets %0d, %0d) shown in epoch %0d (resets %0d, %0d)",
        head_id.epoch,
        head_id.core_gen,
        head_id.disp_gen,
        live_id.epoch,
        live_id.core_gen,
        live_id.disp_gen
    );

  // An entry of the same resets reaches the read stage with the current
  // number but an older epoch
  entry_id_t read_id;
  logic      read_come_round;

  assign read_id = shadow[raddr];
  assign read_come_round = read_id.core_gen == live_id.core_gen &&
                           read_id.disp_gen == live_id.disp_gen &&
                           read_id.epoch != live_epoch &&
                           read_id.epoch[FRAME_NUM_W-1:0] == frame_num;

  c_number_come_round :
  cover property (@(posedge clk_disp) disable iff (!rst_core_n || !rst_disp_n)
      ram_read && read_come_round);
`endif

endmodule
