// =============================================================================
// th_trk_maint.sv : set/way maintenance command state
// =============================================================================

module th_trk_maint
  import th_pkg::*;
  import th_trk_pkg::*;
#(
    parameter int unsigned SLC_SETS = FULL_SLC_SETS
) (
    input logic i_clk,
    input logic i_rst_n,

    // ---- command from th_regs
    input  logic                             i_maint_valid,
    input  maint_op_e                        i_maint_op,
    input  logic      [$clog2(SLC_SETS)-1:0] i_maint_set,
    input  way_t                             i_maint_way,
    output logic                             o_maint_ready,
    output logic                             o_maint_done,

    // ---- pipeline
    input logic       i_launch,
    input logic       i_p3_valid,
    input outcome_e   i_p3_outcome,
    input logic       i_p3_wb_take,
    input logic       i_release,
    input line_addr_t i_p2_way_addr,

    // ---- th_mem: the command's write-back has had its Comp
    input logic i_wb_done,

    // ---- command state
    output logic                              o_ready,
    output logic                              o_replay,
    output maint_op_e                         o_op,
    output logic       [$clog2(SLC_SETS)-1:0] o_set,
    output way_t                              o_way,
    output logic                              o_hold,
    output line_addr_t                        o_hold_addr,
    output logic                              o_wb_first
);

  localparam int unsigned SLC_SET_W = $clog2(SLC_SETS);

  typedef enum logic [2:0] {
    MAINT_IDLE  = 3'd0,
    MAINT_READY = 3'd1,
    MAINT_PIPE  = 3'd2,
    MAINT_SLEEP = 3'd3,
    MAINT_DRAIN = 3'd4
  } maint_state_e;

  maint_state_e                 state_r;
  maint_state_e                 state_nxt;
  maint_op_e                    op_r;
  logic         [SLC_SET_W-1:0] set_r;
  way_t                         way_r;
  logic                         replay_r;
  logic                         replay_nxt;
  logic                         woken_r;
  logic                         woken_nxt;
  logic                         commit;

  // ---------------------------------------------------------------------------
  // Command state
  // ---------------------------------------------------------------------------

  // Any release can unlock the way or free a write-back entry, so every one
  // wakes a waiting command. One that falls while the pass is in flight is
  // kept, because the pass read the state before it.
  //
  // A commit that took a write-back entry finishes when th_mem reports the
  // subordinate's Comp for that write, so that BUSY stays set until the
  // cleaned line has left the slice.
  assign commit        = i_p3_valid && (i_p3_outcome == OUT_COMMIT);
  assign o_maint_ready = (state_r == MAINT_IDLE) && i_maint_valid;
  assign o_maint_done  = (commit && !i_p3_wb_take) || ((state_r == MAINT_DRAIN) && i_wb_done);

  always_comb begin
    state_nxt  = state_r;
    replay_nxt = replay_r;
    woken_nxt  = woken_r || i_release;
    case (state_r)
      MAINT_IDLE: begin
        if (i_maint_valid) state_nxt = MAINT_READY;
        replay_nxt = 1'b0;
      end
      MAINT_READY: begin
        if (i_launch) state_nxt = MAINT_PIPE;
        woken_nxt = 1'b0;
      end
      MAINT_PIPE: begin
        if (i_p3_valid) begin
          case (i_p3_outcome)
            OUT_COMMIT: state_nxt = i_p3_wb_take ? MAINT_DRAIN : MAINT_IDLE;
            OUT_SCRUB: begin
              state_nxt  = MAINT_READY;
              replay_nxt = 1'b1;
            end
            default: state_nxt = woken_nxt ? MAINT_READY : MAINT_SLEEP;
          endcase
        end
      end
      MAINT_DRAIN: begin
        if (i_wb_done) state_nxt = MAINT_IDLE;
      end
      default: begin
        if (i_release) state_nxt = MAINT_READY;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= MAINT_IDLE;
      replay_r <= 1'b0;
      woken_r  <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      replay_r <= replay_nxt;
      woken_r  <= woken_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r  <= MAINT_CLEAN;
      set_r <= '0;
      way_r <= '0;
    end else if (o_maint_ready) begin
      op_r  <= i_maint_op;
      set_r <= i_maint_set;
      way_r <= i_maint_way;
    end
  end

  assign o_ready  = state_r == MAINT_READY;
  assign o_replay = replay_r;
  assign o_op     = op_r;
  assign o_set    = set_r;
  assign o_way    = way_r;

  // ---------------------------------------------------------------------------
  // Line hold
  // ---------------------------------------------------------------------------

  // A pass that finds WAY locked keeps the line held in WAY, and new requests
  // to that line wait at the ingress head until the command commits. Replays
  // and woken waiters still launch, so the chain on the line drains and the
  // way unlocks even under unbroken traffic.
  logic       hold_r;
  line_addr_t hold_addr_r;
  line_addr_t way_addr_p3_r;
  logic       locked_p3;

  assign locked_p3 = i_p3_valid && (i_p3_outcome == OUT_WAIT);

  always_ff @(posedge i_clk) begin
    way_addr_p3_r <= i_p2_way_addr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r      <= 1'b0;
      hold_addr_r <= '0;
    end else if (commit) begin
      hold_r <= 1'b0;
    end else if (locked_p3) begin
      hold_r      <= 1'b1;
      hold_addr_r <= way_addr_p3_r;
    end
  end

  assign o_hold      = hold_r;
  assign o_hold_addr = hold_addr_r;

  // ---------------------------------------------------------------------------
  // Write-back entry for a waiting command
  // ---------------------------------------------------------------------------

  // A command that found no write-back entry takes the next one. Until its
  // pass commits, other passes see none free and park, and the command does
  // not wait behind them, so victims made in every cycle cannot starve it.
  logic wb_wait_p3;
  logic wb_wait_r;

  assign wb_wait_p3 = i_p3_valid && (i_p3_outcome == OUT_PARK);
  assign o_wb_first = wb_wait_r || wb_wait_p3;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wb_wait_r <= 1'b0;
    else if (i_p3_valid) wb_wait_r <= wb_wait_p3;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_maint_taken_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_ready |-> state_r == MAINT_IDLE);

  a_maint_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p3_valid |-> state_r == MAINT_PIPE);

  a_maint_launch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch |-> state_r == MAINT_READY);

  a_maint_hold_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> state_r != MAINT_IDLE);

  a_maint_hold_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |=> !hold_r);

  a_maint_wb_done_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_done |-> state_r == MAINT_DRAIN)
  else $error("th_trk_maint: write-back completion with no command waiting for it");

  a_maint_drain_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == MAINT_DRAIN |-> !hold_r && !wb_wait_r && !i_p3_valid);

  a_maint_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_done |=> state_r == MAINT_IDLE);

  a_maint_wb_wait_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_wait_r |-> state_r != MAINT_IDLE);
`endif

endmodule
