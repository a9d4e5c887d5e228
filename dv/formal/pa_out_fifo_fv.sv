// ============================================================================
// pa_out_fifo_fv.sv : formal harness for the output FIFO
// ============================================================================

module pa_out_fifo_fv
  import pa_pkg::*;
#(
    parameter int unsigned DEPTH     = 4,
    parameter int unsigned RESET_LEN = 4,
    parameter bit          RESETS    = 1'b1
) (
    input logic                   gclk,
    input logic                   core_tick,
    input logic                   disp_tick,
    input logic                   core_reset_req,
    input logic                   disp_reset_req,
    input logic                   in_valid,
    input logic [FRAME_NUM_W-1:0] in_frame,
    input logic                   in_sof,
    input logic                   abort_req,
    input logic                   eye_en,
    input logic                   cfg_load,
    input rgb_t                   fallback_color,
    input logic                   disp_go,
    input logic                   disp_start_req,
    input logic                   disp_active_req
);

  // ==========================================================================
  // Clocks
  // ==========================================================================
  // Both clocks are gated from one formal clock, and the flow turns the gates
  // into enables. The two clocks tick in any pattern.
  logic core_gate;
  logic disp_gate;
  logic clk_core;
  logic clk_disp;

  always_latch begin
    if (!gclk) begin
      core_gate = core_tick;
      disp_gate = disp_tick;
    end
  end

  assign clk_core = gclk & core_gate;
  assign clk_disp = gclk & disp_gate;

  // ==========================================================================
  // Resets
  // ==========================================================================
  // Each reset is held for at least RESET_LEN clocks of both domains, and
  // both are held at the start. Without RESETS, only the start reset is
  // applied.
  typedef logic [$clog2(RESET_LEN+1)-1:0] reset_len_t;

  logic       rst_core_n = 1'b0;
  logic       rst_disp_n = 1'b0;
  reset_len_t core_reset_own = '0;
  reset_len_t core_reset_far = '0;
  reset_len_t disp_reset_own = '0;
  reset_len_t disp_reset_far = '0;

  always_ff @(posedge clk_core) begin
    rst_core_n <= !(RESETS && core_reset_req) &&
                  (rst_core_n || (core_reset_own == RESET_LEN && core_reset_far == RESET_LEN));
  end

  always_ff @(posedge clk_disp) begin
    rst_disp_n <= !(RESETS && disp_reset_req) &&
                  (rst_disp_n || (disp_reset_own == RESET_LEN && disp_reset_far == RESET_LEN));
  end

  always_ff @(posedge gclk) begin
    if (rst_core_n) begin
      core_reset_own <= '0;
      core_reset_far <= '0;
    end else begin
      if (core_tick && core_reset_own != RESET_LEN) begin
        core_reset_own <= core_reset_own + 1'b1;
      end
      if (disp_tick && core_reset_far != RESET_LEN) begin
        core_reset_far <= core_reset_far + 1'b1;
      end
    end
    if (rst_disp_n) begin
      disp_reset_own <= '0;
      disp_reset_far <= '0;
    end else begin
      if (disp_tick && disp_reset_own != RESET_LEN) begin
        disp_reset_own <= disp_reset_own + 1'b1;
      end
      if (core_tick && disp_reset_far != RESET_LEN) begin
        disp_reset_far <= disp_reset_far + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Display timing
  // ==========================================================================
  // The timing starts with a frame start, and the number steps at every
  // frame start. The first active clock of a frame carries sof.
  pa_disp_if disp ();

  logic sof_due;
  logic start_now;
  logic active_now;

  assign start_now  = disp_go && (!disp.running || disp_start_req);
  assign active_now = disp_go && disp.running && !start_now && disp_active_req;

  always_ff @(posedge clk_disp) begin
    if (!rst_disp_n) begin
      disp.running     <= 1'b0;
      disp.frame_start <= 1'b0;
      disp.frame_num   <= '1;
      disp.active      <= 1'b0;
      disp.sof         <= 1'b0;
      sof_due          <= 1'b0;
    end else begin
      disp.running     <= disp_go;
      disp.frame_start <= start_now;
      disp.active      <= active_now;
      disp.sof         <= active_now && sof_due;
      if (start_now) begin
        disp.frame_num <= disp.frame_num + 1'b1;
        sof_due        <= 1'b1;
      end else if (active_now) begin
        sof_due <= 1'b0;
      end
    end
  end

  assign disp.sol = 1'b0;
  assign disp.eol = 1'b0;

  // ==========================================================================
  // Producer
  // ==========================================================================
  // Quads, their frame numbers and the abort are free.
  pa_out_if in ();
  pa_frame_if frame ();

  assign in.valid          = in_valid;
  assign in.data.frame     = in_frame;
  assign in.data.sof       = in_sof;
  assign in.data.eol       = 1'b0;
  assign in.data.pix       = '0;
  assign frame.flush       = 1'b0;
  assign frame.run         = 1'b0;
  assign frame.abort       = abort_req;
  assign frame.frame       = '0;
  assign frame.rd_busy     = 1'b0;
  assign frame.coord_slice = '0;
  assign frame.coord_done  = 1'b0;

  // ==========================================================================
  // Unit
  // ==========================================================================
  pa_stream_if stream ();

  logic line_done;
  logic underflow;
  logic cnt_substituted;

  pa_out_fifo #(
      .DEPTH(DEPTH)
  ) u_out_fifo (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .clk_disp       (clk_disp),
      .rst_disp_n     (rst_disp_n),
      .in             (in),
      .frame          (frame),
      .eye_en         (eye_en),
      .cfg_load       (cfg_load),
      .fallback_color (fallback_color),
      .line_done      (line_done),
      .underflow      (underflow),
      .cnt_substituted(cnt_substituted),
      .disp           (disp),
      .stream         (stream)
  );

  // ==========================================================================
  // Reach
  // ==========================================================================
  // A quad is shown after the display side has given up a failed frame and
  // come back at the next frame start, and after a reset of each domain.
  logic resynced = 1'b0;
  logic core_reset_seen = 1'b0;
  logic disp_reset_seen = 1'b0;
  logic core_was_running = 1'b0;
  logic disp_was_running = 1'b0;

  always_ff @(posedge clk_disp) begin
    if (u_out_fifo.failed) begin
      resynced <= disp.frame_start;
    end
  end

  always_ff @(posedge gclk) begin
    core_was_running <= core_was_running || rst_core_n;
    disp_was_running <= disp_was_running || rst_disp_n;
    core_reset_seen  <= core_reset_seen || (core_was_running && !rst_core_n);
    disp_reset_seen  <= disp_reset_seen || (disp_was_running && !rst_disp_n);
  end

  always_comb begin
    c_shown_after_resync : cover (resynced && u_out_fifo.take_head);
    c_shown_after_core_reset : cover (core_reset_seen && u_out_fifo.take_head);
    c_shown_after_disp_reset : cover (disp_reset_seen && u_out_fifo.take_head);
  end

endmodule
