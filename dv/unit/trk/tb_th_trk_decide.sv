// =============================================================================
// tb_th_trk_decide.sv : copy-back CMO decisions of th_trk_decide
// =============================================================================

module tb_th_trk_decide;

  import th_pkg::*;
  import th_trk_pkg::*;

  localparam cluster_t REQUESTER = cluster_t'(1);

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  req_flit_t  req;
  cfg_t       cfg;
  logic       sf_hit;
  presence_t  sf_presence;
  logic       sf_owner_valid;
  cluster_t   sf_owner;
  logic       slc_hit;
  logic       slc_hit_dirty;
  decision_t  dec;
  logic       int_take;
  trk_idx_t   victim_trk;

  th_trk_decide u_dut (
      .i_home_nid          (node_id_t'(64)),
      .i_trk               (trk_idx_t'(5)),
      .i_req               (req),
      .i_cfg               (cfg),
      .i_replay_flag       (1'b0),
      .i_rsv_valid         (1'b0),
      .i_rsv_trk           ('0),
      .i_sf_hit            (sf_hit),
      .i_sf_hit_way        (way_t'(2)),
      .i_sf_presence       (sf_presence),
      .i_sf_owner_valid    (sf_owner_valid),
      .i_sf_owner          (sf_owner),
      .i_sf_err            (1'b0),
      .i_sf_alloc_avail    (1'b1),
      .i_sf_alloc_way      (way_t'(3)),
      .i_sf_victim_valid   (1'b0),
      .i_sf_victim_addr    ('0),
      .i_sf_victim_presence('0),
      .i_slc_hit           (slc_hit),
      .i_slc_hit_way       (way_t'(4)),
      .i_slc_hit_dirty     (slc_hit_dirty),
      .i_slc_err           (1'b0),
      .i_slc_alloc_avail   (1'b1),
      .i_slc_alloc_way     (way_t'(6)),
      .i_slc_victim_valid  (1'b0),
      .i_slc_victim_dirty  (1'b0),
      .i_slc_victim_addr   ('0),
      .i_hz_match          (1'b0),
      .i_hz_own            (1'b0),
      .i_excl_pass         (1'b0),
      .i_atomic_slot_avail (1'b1),
      .i_int_avail         (1'b1),
      .i_int_trk           (trk_idx_t'(7)),
      .i_tracker_list_busy (1'b0),
      .i_wb_avail          (1'b1),
      .i_wb_list_busy      (1'b0),
      .i_maint             (1'b0),
      .i_maint_op          (maint_op_e'(0)),
      .i_maint_way         ('0),
      .i_maint_way_valid   (1'b0),
      .i_maint_way_dirty   (1'b0),
      .i_maint_way_addr    ('0),
      .i_maint_way_locked  (1'b0),
      .o_dec               (dec),
      .o_int_take          (int_take),
      .o_victim_trk        (victim_trk)
  );

  // ---------------------------------------------------------------------------
  // SF states at the pass
  // ---------------------------------------------------------------------------

  typedef struct {
    string     name;
    logic      hit;
    presence_t presence;
    logic      owner_valid;
    cluster_t  owner;
  } sf_state_t;

  function automatic presence_t bits(int unsigned a, int b = -1);
    presence_t result;
    result = presence_t'(1) << a;
    if (b >= 0) result |= presence_t'(1) << b;
    return result;
  endfunction

  sf_state_t states[$];

  task automatic fill_states();
    states.push_back('{"miss", 1'b0, '0, 1'b0, '0});
    states.push_back('{"R owner alone", 1'b1, bits(1), 1'b1, cluster_t'(1)});
    states.push_back('{"R owner, sharer", 1'b1, bits(1, 2), 1'b1, cluster_t'(1)});
    states.push_back('{"R listed, no owner", 1'b1, bits(1, 2), 1'b0, '0});
    states.push_back('{"R gone, other owner", 1'b1, bits(2), 1'b1, cluster_t'(2)});
    states.push_back('{"R gone, no owner", 1'b1, bits(2, 3), 1'b0, '0});
    states.push_back('{"R listed, other owner", 1'b1, bits(1, 2), 1'b1, cluster_t'(2)});
    states.push_back('{"R gone, owner and sharer", 1'b1, bits(5, 30), 1'b1, cluster_t'(30)});
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int unsigned errors = 0;
  int unsigned cases = 0;

  task automatic fail(string what, string where);
    errors++;
    if (errors <= 30) $display("ERROR %s: %s", where, what);
  endtask

  task automatic check_pass(req_opcode_e opcode, sf_state_t state, logic hit, logic dirty,
                            logic cmo_alloc);
    string     where;
    logic      listed;
    logic      lost;
    logic      persist;
    logic      clean_inv;
    presence_t others;
    logic      expect_snoop;

    where = $sformatf("%s, SF %s, SLC %s, CMO alloc %0d", opcode.name(), state.name,
                      !hit ? "miss" : (dirty ? "dirty" : "clean"), cmo_alloc);
    listed = state.hit && state.presence[REQUESTER];
    lost = !listed || (state.owner_valid && state.owner != REQUESTER);
    persist = is_combined_persist_form(opcode);
    clean_inv = opcode == REQ_WRITE_BACK_FULL_CLEAN_INV;
    others = state.hit ? (state.presence & ~bits(REQUESTER)) : '0;
    expect_snoop = (others != '0) && (clean_inv || lost);
    cases++;

    // pass
    if (dec.outcome != OUT_COMMIT) fail("pass not committed", where);
    if (dec.plan.rsp_early_op != RSP_COMP_DBID_RESP || !dec.steps[STEP_RSP_EARLY]
        || !dec.steps[STEP_WDATA])
      fail("CompDBIDResp and copy-back data not planned", where);
    if (!dec.steps[STEP_RSP_CMO]) fail("no CMO response planned", where);

    // snoops
    if (dec.snoop !== expect_snoop)
      fail($sformatf("snoop %0d, expected %0d", dec.snoop, expect_snoop), where);
    if (expect_snoop) begin
      if (dec.snp.targets !== others)
        fail($sformatf("snoop targets %h, expected %h", dec.snp.targets, others), where);
      if (dec.snp.opcode != (clean_inv ? SNP_CLEAN_INVALID : SNP_CLEAN_SHARED))
        fail($sformatf("snoop opcode %s", dec.snp.opcode.name()), where);
      if (dec.snp.forward || !dec.snp.do_not_goto_sd) fail("snoop forwards or allows SD", where);
      if (!dec.steps[STEP_SNP_WAIT]) fail("CMO response does not wait for the snoops", where);
      if (dec.plan.snp_mode != SNP_MODE_WRITEBACK) fail("dirty snoop data not written", where);
      if (cmo_rsp_ready(dec.steps)) fail("CMO response ready at the pass", where);
      if (persist && cmo_send_ready(dec.steps)) fail("persist CMO ready at the pass", where);

      // dirty snoop data goes to the SLC copy on a hit, down otherwise
      if (!persist && hit) begin
        if (!dec.plan.slc_way_valid || dec.plan.slc_way != way_t'(4) || !dec.slc_set_dirty)
          fail("dirty snoop data not aimed at the SLC copy", where);
      end else if (!persist && dec.slc_fill) begin
        if (lost) fail("SLC way allocated for a requester that lost the line", where);
      end else if (dec.plan.slc_way_valid) begin
        fail("dirty snoop data aimed at the SLC", where);
      end
    end else if (dec.steps[STEP_SNP_WAIT]) begin
      fail("snoop wait without a snoop", where);
    end

    // requester data is never written once the line was lost
    if (lost && !clean_inv) begin
      if (dec.plan.cb_mode != CB_MODE_NONE)
        fail($sformatf("copy-back data mode %s", dec.plan.cb_mode.name()), where);
      if (dec.slc_fill) fail("SLC way allocated", where);
      if (persist && hit && dirty) begin
        if (!dec.steps[STEP_SLC_DATA] || !dec.steps[STEP_MEM_WR] || !dec.plan.keep_write)
          fail("dirty SLC copy not written down", where);
      end else if ((dec.steps & WRITE_STEPS) != '0) begin
        fail($sformatf("write planned before any snoop result (%h)", dec.steps & WRITE_STEPS), where);
      end
    end

    // persist steps
    if (persist) begin
      if (!dec.steps[STEP_CMO_SEND] || !dec.steps[STEP_CMO_COMP] || !dec.steps[STEP_CMO_PERSIST]
          || !dec.steps[STEP_RSP_PERSIST])
        fail("persist steps missing", where);
      if (hit && !dec.slc_invalidate) fail("SLC copy kept by a persist form", where);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  initial begin
    req_opcode_e forms[5];
    forms = '{
        REQ_WRITE_BACK_FULL_CLEAN_SH,
        REQ_WRITE_CLEAN_FULL_CLEAN_SH,
        REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP,
        REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP,
        REQ_WRITE_BACK_FULL_CLEAN_INV
    };

    fill_states();
    req                = '0;
    req.src_id         = node_id_t'(REQUESTER);
    req.txn_id         = txn_id_t'(9);
    req.size           = SIZE_64;
    req.addr           = pa_t'(64'h0004_2C40);
    req.snp_attr       = 1'b1;
    cfg                = '0;
    cfg.dct_en         = 1'b1;
    cfg.dmt_en         = 1'b1;
    cfg.dwt_en         = 1'b1;
    cfg.alloc_en       = '0;
    sf_hit             = 1'b0;
    sf_presence        = '0;
    sf_owner_valid     = 1'b0;
    sf_owner           = '0;
    slc_hit            = 1'b0;
    slc_hit_dirty      = 1'b0;
    #1;

    foreach (forms[f]) begin
      foreach (states[s]) begin
        for (int unsigned slc = 0; slc < 3; slc++) begin
          for (int unsigned alloc = 0; alloc < 2; alloc++) begin
            req.opcode     = forms[f];
            sf_hit         = states[s].hit;
            sf_presence    = states[s].presence;
            sf_owner_valid = states[s].owner_valid;
            sf_owner       = states[s].owner;
            slc_hit        = slc != 0;
            slc_hit_dirty  = slc == 2;
            cfg.alloc_en   = '0;
            cfg.alloc_en[ALLOC_COPY_BACK]   = 1'b1;
            cfg.alloc_en[ALLOC_WRITE_EVICT] = 1'b1;
            cfg.alloc_en[ALLOC_CMO]         = alloc[0];
            #1;
            check_pass(forms[f], states[s], slc_hit, slc_hit_dirty, alloc[0]);
          end
        end
      end
    end

    if (errors != 0) $fatal(1, "tb_th_trk_decide: %0d errors in %0d passes", errors, cases);
    $display("PASS tb_th_trk_decide (%0d passes)", cases);
    $finish;
  end

endmodule
