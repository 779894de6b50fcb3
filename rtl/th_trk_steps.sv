// =============================================================================
// th_trk_steps.sv : tracker step completion and readiness
// =============================================================================

module th_trk_steps
  import th_pkg::*;
  import th_trk_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // ---- pass results and entry fields
    input logic   [NUM_TRACKERS-1:0] i_load,
    input steps_t [NUM_TRACKERS-1:0] i_load_steps,
    input logic   [NUM_TRACKERS-1:0] i_active,
    /* verilator lint_off UNUSEDSIGNAL */
    input plan_t  [NUM_TRACKERS-1:0] i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [NUM_TRACKERS-1:0] i_fill,
    input logic   [NUM_TRACKERS-1:0] i_fill_read,
    input logic   [NUM_TRACKERS-1:0] i_dbuf_full,

    // ---- completion events
    input logic                          i_snp_done_valid,
    input snp_done_t                     i_snp_done,
    input logic      [MEM_EVT_PORTS-1:0] i_mem_evt_valid,
    input mem_evt_t  [MEM_EVT_PORTS-1:0] i_mem_evt,
    input logic                          i_slc_rd_valid,
    input trk_idx_t                      i_slc_rd_trk,
    input logic                          i_slc_wr_done_valid,
    input trk_idx_t                      i_slc_wr_done_trk,
    input logic                          i_wdat_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input dat_evt_t                      i_wdat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          i_mem_sent_valid,
    input trk_idx_t                      i_mem_sent_trk,
    input logic                          i_req_left_valid,
    input trk_idx_t                      i_req_left_trk,
    input logic                          i_comp_ack_valid,
    input trk_idx_t                      i_comp_ack_trk,
    input logic                          i_atomic_done_valid,
    input trk_idx_t                      i_atomic_done_trk,

    // ---- scheduler issues
    input logic                            i_rsp_fire,
    input logic [$clog2(NUM_TRACKERS)-1:0] i_rsp_idx,
    input logic                            i_rsp_early,
    input logic                            i_dat_fire,
    input logic [$clog2(NUM_TRACKERS)-1:0] i_dat_idx,
    input logic                            i_mem_fire,
    input logic [$clog2(NUM_TRACKERS)-1:0] i_mem_idx,
    input logic                            i_mem_is_read,
    input logic                            i_mem_is_cmo,
    input logic                            i_slc_fire,
    input logic [$clog2(NUM_TRACKERS)-1:0] i_slc_idx,
    input logic                            i_slc_is_read,
    input logic                            i_snp_fire,
    input logic [$clog2(NUM_TRACKERS)-1:0] i_snp_idx,
    input logic                            i_atomic_fire,
    input logic [$clog2(NUM_TRACKERS)-1:0] i_atomic_idx,

    // ---- steps and readiness
    output steps_t    [NUM_TRACKERS-1:0] o_steps,
    output resp_err_e [NUM_TRACKERS-1:0] o_sub_err,
    output logic      [NUM_TRACKERS-1:0] o_rdy_rsp,
    output logic      [NUM_TRACKERS-1:0] o_rdy_dat,
    output logic      [NUM_TRACKERS-1:0] o_rdy_mem,
    output logic      [NUM_TRACKERS-1:0] o_rdy_slc,
    output logic      [NUM_TRACKERS-1:0] o_rdy_snp,
    output logic      [NUM_TRACKERS-1:0] o_rdy_atomic,
    output logic      [NUM_TRACKERS-1:0] o_rdy_free
);

  localparam int unsigned N = NUM_TRACKERS;

  steps_t    [N-1:0] steps_r;
  resp_err_e [N-1:0] sub_err_r;
  logic      [N-1:0] cancel_r;
  logic      [N-1:0] snp_dirty_r;
  logic      [N-1:0] req_unsent_r;

  assign o_steps   = steps_r;
  assign o_sub_err = sub_err_r;

  // ---------------------------------------------------------------------------
  // Readiness
  // ---------------------------------------------------------------------------

  // The last response follows the snoops, and for a DWT write the
  // subordinate's Comp as well. RespSepData also waits until its
  // ReadNoSnpSep is on tx_req, because th_mem takes the command into its
  // request register before a link credit lets it leave.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic steps_t late_deps(plan_t plan);
    return FETCH_AFTER | (plan.late_after_write ? WRITE_STEPS : '0)
           | (plan.late_after_read ? READ_ISSUE_STEPS : '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */


  always_comb begin
    for (int index = 0; index < N; index++) begin
      steps_t pending;
      logic   late_ready;
      pending = steps_r[index];
      late_ready = pending[STEP_RSP_LATE] && !pending[STEP_RSP_EARLY] &&
          ((pending & late_deps(i_plan[index])) == '0) &&
          !(i_plan[index].late_after_read && req_unsent_r[index]);
      o_rdy_rsp[index] = i_active[index] && (pending[STEP_RSP_EARLY] || late_ready ||
                                             cmo_rsp_ready(pending) || persist_rsp_ready(pending));
      // An atomic's CompData carries the old line, so it leaves before the
      // result is written, and the execute waits until it has left.
      o_rdy_dat[index] = i_active[index] && pending[STEP_COMPDATA] && ((pending & OLD_LINE_STEPS) == '0);
      o_rdy_atomic[index] = i_active[index] && pending[STEP_ATOMIC] && !pending[STEP_COMPDATA]
                          && ((pending & OLD_LINE_STEPS) == '0);
      o_rdy_mem[index]   = i_active[index]
                         && ((pending[STEP_MEM_RD] && ((pending & FETCH_AFTER) == '0))
                             || (pending[STEP_MEM_WR] && ((pending & DATA_IN_STEPS) == '0))
                             || cmo_send_ready(pending));
      o_rdy_slc[index]   = i_active[index]
                         && ((pending[STEP_SLC_RD] && ((pending & FETCH_AFTER) == '0))
                             || (pending[STEP_SLC_WR] && ((pending & DATA_IN_STEPS) == '0)));
      o_rdy_snp[index]   = i_active[index]
                         && (pending[STEP_SNP_SEND]
                             || (pending[STEP_STASH_SEND] && ((pending & RSP_STEPS) == '0)));
      o_rdy_free[index] = i_active[index] && (pending == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Snoop result
  // ---------------------------------------------------------------------------

  // Fallback steps a gathered snoop result enables
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic steps_t snoop_fallback(plan_t plan, snp_done_t done, logic full);
    steps_t add;
    steps_t fetch;
    add = '0;
    if (plan.slc_way_valid) begin
      fetch = step_bit(STEP_SLC_RD) | step_bit(STEP_SLC_DATA);
    end else begin
      fetch = step_bit(STEP_MEM_RD) | step_bit(STEP_MEM_DATA);
    end
    case (plan.snp_mode)
      SNP_MODE_FALLBACK, SNP_MODE_UNIQUE: begin
        if (!done.forwarded) begin
          add |= step_bit(STEP_COMPDATA);
          if (done.data_received) begin
            if (!full) add |= fetch;
          end else if (plan.fallback_dmt && !plan.slc_way_valid) begin
            // DMT: the subordinate sends the data, so the slice sends none
            add = step_bit(STEP_MEM_RD) | step_bit(STEP_MEM_DATA);
          end else begin
            add |= fetch;
          end
          if (done.dirty_received && plan.snp_mode == SNP_MODE_FALLBACK) begin
            add |= plan.slc_way_valid ? (step_bit(STEP_SLC_WR) | step_bit(STEP_SLC_WR_DONE)) :
                (step_bit(STEP_MEM_WR) | step_bit(STEP_MEM_ACC));
          end
        end
      end
      SNP_MODE_WRITEBACK: begin
        if (done.dirty_received) begin
          if (plan.slc_way_valid) begin
            add |= step_bit(STEP_SLC_WR) | step_bit(STEP_SLC_WR_DONE);
            if (!full) add |= step_bit(STEP_SLC_RD) | step_bit(STEP_SLC_DATA);
          end else begin
            add |= step_bit(STEP_MEM_WR) | step_bit(STEP_MEM_ACC);
          end
        end
      end
      SNP_MODE_FILL: begin
        if (!full) add = step_bit(STEP_MEM_RD) | step_bit(STEP_MEM_DATA);
      end
      default: add = '0;
    endcase
    return add;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------

  logic mem_evt_hit[N][MEM_EVT_PORTS];

  always_comb begin
    for (int index = 0; index < N; index++) begin
      for (int port = 0; port < MEM_EVT_PORTS; port++) begin
        mem_evt_hit[index][port] = i_mem_evt_valid[port]
                                   && (i_mem_evt[port].trk == trk_idx_t'(index));
      end
    end
  end

  // A pass loads the steps of its plan, and events of the same cycle act on
  // the loaded steps.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r     <= '0;
      sub_err_r   <= '{default: RESP_ERR_OK};
      cancel_r    <= '0;
      snp_dirty_r <= '0;
    end else begin
      for (int index = 0; index < N; index++) begin
        steps_t    steps_nxt;
        resp_err_e sub_err_nxt;
        logic      cancel_nxt;
        logic      snp_dirty_nxt;

        steps_nxt     = i_load[index] ? i_load_steps[index] : steps_r[index];
        sub_err_nxt   = i_load[index] ? RESP_ERR_OK : sub_err_r[index];
        cancel_nxt    = i_load[index] ? 1'b0 : cancel_r[index];
        snp_dirty_nxt = i_load[index] ? 1'b0 : snp_dirty_r[index];

        // events
        // A stash snoop is sent only after every other snoop is answered.
        if (i_snp_done_valid && (i_snp_done.trk == trk_idx_t'(index))) begin
          if (steps_r[index][STEP_SNP_WAIT]) begin
            steps_nxt[STEP_SNP_WAIT] = 1'b0;
            steps_nxt |= snoop_fallback(i_plan[index], i_snp_done, i_dbuf_full[index]);
            if (i_snp_done.dirty_received) snp_dirty_nxt = 1'b1;
          end else begin
            steps_nxt[STEP_STASH_WAIT] = 1'b0;
          end
        end
        if (i_snp_fire && (i_snp_idx == $clog2(N)'(index))) begin
          if (steps_r[index][STEP_SNP_SEND]) steps_nxt[STEP_SNP_SEND] = 1'b0;
          else steps_nxt[STEP_STASH_SEND] = 1'b0;
        end
        if (i_atomic_fire && (i_atomic_idx == $clog2(N)'(index))) steps_nxt[STEP_ATOMIC] = 1'b0;
        if (i_atomic_done_valid && (i_atomic_done_trk == trk_idx_t'(index))) begin
          steps_nxt[STEP_ATOMIC_DONE] = 1'b0;
        end
        for (int port = 0; port < MEM_EVT_PORTS; port++) begin
          if (mem_evt_hit[index][port]) begin
            case (i_mem_evt[port].kind)
              MEM_EVT_DATA:     steps_nxt[STEP_MEM_DATA] = 1'b0;
              MEM_EVT_COMP:     steps_nxt[STEP_MEM_ACC] = 1'b0;
              MEM_EVT_COMP_ACK: steps_nxt[STEP_COMPACK] = 1'b0;
              // DMT data is known delivered when the subordinate's receipt arrives
              MEM_EVT_RECEIPT:  steps_nxt[STEP_MEM_DATA] = 1'b0;
              MEM_EVT_COMP_CMO: steps_nxt[STEP_CMO_COMP] = 1'b0;
              MEM_EVT_PERSIST:  steps_nxt[STEP_CMO_PERSIST] = 1'b0;
              MEM_EVT_COMP_PERSIST: begin
                steps_nxt[STEP_CMO_COMP]    = 1'b0;
                steps_nxt[STEP_CMO_PERSIST] = 1'b0;
              end
              default:          ;
            endcase
            if (i_mem_evt[port].kind inside {MEM_EVT_DATA, MEM_EVT_COMP, MEM_EVT_RECEIPT,
                                             MEM_EVT_COMP_CMO, MEM_EVT_PERSIST,
                                             MEM_EVT_COMP_PERSIST}
                && i_mem_evt[port].resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR}) begin
              sub_err_nxt = i_mem_evt[port].resp_err;
            end
          end
        end
        // A slice-issued write counts as accepted once its data flit has
        // left, so a response that waits for it never overtakes the data.
        if (i_mem_sent_valid && (i_mem_sent_trk == trk_idx_t'(index))
            && !i_plan[index].mem_wr_dwt) begin
          steps_nxt[STEP_MEM_ACC] = 1'b0;
        end
        if (i_slc_rd_valid && (i_slc_rd_trk == trk_idx_t'(index))) begin
          steps_nxt[STEP_SLC_DATA] = 1'b0;
        end
        if (i_slc_wr_done_valid && (i_slc_wr_done_trk == trk_idx_t'(index))) begin
          steps_nxt[STEP_SLC_WR_DONE] = 1'b0;
        end
        if (i_comp_ack_valid && (i_comp_ack_trk == trk_idx_t'(index))) begin
          steps_nxt[STEP_COMPACK] = 1'b0;
        end
        if (i_wdat_valid && (i_wdat.trk == trk_idx_t'(index))) begin
          steps_nxt[STEP_WDATA] = 1'b0;
          if (i_wdat.opcode == DAT_NCB_WR_DATA_COMP_ACK) steps_nxt[STEP_COMPACK] = 1'b0;
          // A way filled at the pass must still be written whole, so a
          // cancelled write that planned no memory read adds one.
          if (i_wdat.opcode == DAT_WRITE_DATA_CANCEL && i_plan[index].cb_mode == CB_MODE_NONE) begin
            cancel_nxt = 1'b1;
            if (i_fill_read[index]) steps_nxt |= step_bit(STEP_MEM_RD) | step_bit(STEP_MEM_DATA);
          end
          // A copy-back acts on the state in its data: with I nothing is
          // written and a newly allocated way is filled from memory, and
          // clean data is written only into a newly allocated way.
          if (i_plan[index].cb_mode != CB_MODE_NONE) begin
            if (i_wdat.resp == RESP_I || i_wdat.be_empty) begin
              // A WriteBackPtl read memory at the pass already.
              if (i_plan[index].cb_mode == CB_MODE_SLC_NEW) begin
                if (i_fill_read[index])
                  steps_nxt |= step_bit(STEP_MEM_RD) | step_bit(STEP_MEM_DATA);
              end else begin
                steps_nxt &= ~(step_bit(STEP_SLC_WR) | step_bit(STEP_SLC_WR_DONE) |
                               step_bit(STEP_MEM_WR) | step_bit(STEP_MEM_ACC));
              end
            end else if (i_wdat.resp inside {RESP_SC, RESP_UC}
                         && i_plan[index].cb_mode != CB_MODE_SLC_NEW) begin
              steps_nxt &= ~(step_bit(STEP_SLC_WR) | step_bit(STEP_SLC_WR_DONE) |
                             step_bit(STEP_MEM_WR) | step_bit(STEP_MEM_ACC));
            end
          end
        end

        // A cancelled write still writes the dirty snoop data it gathered, but
        // with none there is nothing to write and the copy stays as it is.
        if (cancel_nxt && !i_fill[index] && !i_plan[index].keep_write && !snp_dirty_nxt && !steps_nxt[STEP_SNP_WAIT]) begin
          steps_nxt &= ~WRITE_STEPS;
        end

        // schedulers
        if (i_rsp_fire && (i_rsp_idx == $clog2(N)'(index))) begin
          if (i_rsp_early) steps_nxt[STEP_RSP_EARLY] = 1'b0;
          else steps_nxt[STEP_RSP_LATE] = 1'b0;
          if (!i_rsp_early && !steps_r[index][STEP_RSP_LATE]) begin
            steps_nxt &= ~cmo_rsp_clears(steps_r[index]);
          end
        end
        if (i_dat_fire && (i_dat_idx == $clog2(N)'(index))) steps_nxt[STEP_COMPDATA] = 1'b0;
        if (i_mem_fire && (i_mem_idx == $clog2(N)'(index))) begin
          if (i_mem_is_read) steps_nxt[STEP_MEM_RD] = 1'b0;
          else steps_nxt[STEP_MEM_WR] = 1'b0;
          if (i_mem_is_cmo) steps_nxt[STEP_CMO_SEND] = 1'b0;
        end
        if (i_slc_fire && (i_slc_idx == $clog2(N)'(index))) begin
          if (i_slc_is_read) steps_nxt[STEP_SLC_RD] = 1'b0;
          else steps_nxt[STEP_SLC_WR] = 1'b0;
        end

        steps_r[index]     <= steps_nxt;
        sub_err_r[index]   <= sub_err_nxt;
        cancel_r[index]    <= cancel_nxt;
        snp_dirty_r[index] <= snp_dirty_nxt;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Downstream request on the link
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_unsent_r <= '0;
    end else begin
      for (int index = 0; index < N; index++) begin
        if (i_mem_fire && (i_mem_idx == $clog2(N)'(index))) req_unsent_r[index] <= 1'b1;
        else if (i_req_left_valid && (i_req_left_trk == trk_idx_t'(index)))
          req_unsent_r[index] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_slc_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slc_rd_valid |-> steps_r[i_slc_rd_trk][STEP_SLC_DATA])
  else $error("SLC data for tracker %0d that waits for none", i_slc_rd_trk);

  a_wdat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wdat_valid |-> steps_r[i_wdat.trk][STEP_WDATA])
  else $error("write data for tracker %0d that waits for none", i_wdat.trk);

  // A tracker has at most one downstream request between th_mem and the
  // link, and frees only after it has left.
  a_req_left_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_left_valid |-> req_unsent_r[i_req_left_trk[$clog2(
      N
  )-1:0]])
  else $error("downstream request of tracker %0d left twice", i_req_left_trk);

  a_req_one_unsent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_fire |-> !req_unsent_r[i_mem_idx]
                   || (i_req_left_valid && (i_req_left_trk == trk_idx_t'(i_mem_idx))))
  else $error("tracker %0d issued a downstream request before its last one left", i_mem_idx);

  for (genvar index = 0; index < N; index++) begin : g_unsent_check
    a_free_after_sent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rdy_free[index] |-> !req_unsent_r[index])
    else $error("tracker %0d frees with a downstream request not yet sent", index);
  end

  a_atomic_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_atomic_done_valid |-> steps_r[i_atomic_done_trk][STEP_ATOMIC_DONE]
                            && !steps_r[i_atomic_done_trk][STEP_ATOMIC])
  else $error("atomic result for tracker %0d that waits for none", i_atomic_done_trk);

  // th_mem reports a Comp only for a DWT write and a ReadReceipt only for a
  // DMT or separate read, as the slice learns of its own writes and reads
  // from the data.
  for (genvar port = 0; port < MEM_EVT_PORTS; port++) begin : g_evt_check
    a_comp_is_dwt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_evt_valid[port] && (i_mem_evt[port].kind == MEM_EVT_COMP)
      |-> i_plan[i_mem_evt[port].trk].mem_wr_dwt)
    else $error("Comp for tracker %0d, whose write has no DWT", i_mem_evt[port].trk);

    a_receipt_is_dmt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_evt_valid[port] && (i_mem_evt[port].kind == MEM_EVT_RECEIPT)
      |-> i_plan[i_mem_evt[port].trk].mem_rd_dmt)
    else $error("ReadReceipt for tracker %0d, whose read has no DMT", i_mem_evt[port].trk);
  end
`endif

endmodule
