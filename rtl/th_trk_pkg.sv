// =============================================================================
// th_trk_pkg.sv : tracker plan steps and pipeline decision types
// =============================================================================

package th_trk_pkg;

  import th_pkg::*;

  // ---------------------------------------------------------------------------
  // Plan steps
  // ---------------------------------------------------------------------------

  typedef enum int unsigned {
    STEP_SNP_SEND    = 0,   // deferred snoop command
    STEP_SNP_WAIT    = 1,   // every snoop response gathered
    STEP_MEM_RD      = 2,   // downstream read to issue
    STEP_MEM_DATA    = 3,   // downstream data into the line buffer
    STEP_SLC_RD      = 4,   // SLC data read to issue
    STEP_SLC_DATA    = 5,   // SLC data into the line buffer
    STEP_WDATA       = 6,   // requester write data
    STEP_RSP_EARLY   = 7,   // first response, no precondition
    STEP_COMPDATA    = 8,   // CompData from the line buffer
    STEP_MEM_WR      = 9,   // downstream write to issue
    STEP_MEM_ACC     = 10,  // downstream write accepted (or DWT Comp)
    STEP_SLC_WR      = 11,  // SLC data write to issue
    STEP_SLC_WR_DONE = 12,  // SLC data write finished
    STEP_RSP_LATE    = 13,  // last response, after every other step
    STEP_COMPACK     = 14,  // requester CompAck
    STEP_ATOMIC      = 15,  // atomic execute to issue
    STEP_ATOMIC_DONE = 16,  // atomic result in the line buffer
    STEP_STASH_SEND  = 17,  // stash snoop, after the last response
    STEP_STASH_WAIT  = 18,  // stash snoop answered
    STEP_CMO_SEND    = 19,  // CleanSharedPersistSep to issue, after every write
    STEP_CMO_COMP    = 20,  // subordinate CompCMO
    STEP_CMO_PERSIST = 21,  // subordinate Persist
    STEP_RSP_CMO     = 22,  // CompCMO, or the Comp of a persist CMO
    STEP_RSP_PERSIST = 23   // Persist, unless folded into CompPersist
  } step_e;

  localparam int unsigned NUM_STEPS = 24;
  typedef logic [NUM_STEPS-1:0] steps_t;

  function automatic steps_t step_bit(step_e step);
    return steps_t'(1) << step;
  endfunction

  // Steps that must be finished before a step issues
  localparam steps_t DATA_IN_STEPS = (steps_t'(1) << STEP_SNP_SEND) | (steps_t'(1) << STEP_SNP_WAIT)
      | (steps_t'(1) << STEP_MEM_RD) | (steps_t'(1) << STEP_MEM_DATA)
      | (steps_t'(1) << STEP_SLC_RD) | (steps_t'(1) << STEP_SLC_DATA)
      | (steps_t'(1) << STEP_WDATA) | (steps_t'(1) << STEP_ATOMIC)
      | (steps_t'(1) << STEP_ATOMIC_DONE);
  // The old line of an atomic: everything but the atomic itself
  localparam steps_t OLD_LINE_STEPS = DATA_IN_STEPS
      & ~((steps_t'(1) << STEP_ATOMIC) | (steps_t'(1) << STEP_ATOMIC_DONE));
  localparam steps_t RSP_STEPS = (steps_t'(1) << STEP_RSP_EARLY) | (steps_t'(1) << STEP_RSP_LATE);
  localparam steps_t FETCH_AFTER = (steps_t'(1) << STEP_SNP_SEND) | (steps_t'(1) << STEP_SNP_WAIT);
  localparam steps_t WRITE_STEPS = (steps_t'(1) << STEP_MEM_WR) | (steps_t'(1) << STEP_MEM_ACC)
      | (steps_t'(1) << STEP_SLC_WR) | (steps_t'(1) << STEP_SLC_WR_DONE);
  localparam steps_t READ_ISSUE_STEPS = (steps_t'(1) << STEP_MEM_RD);
  // The persist CMO goes down once every write of the line is accepted.
  localparam steps_t CMO_SEND_AFTER = DATA_IN_STEPS | WRITE_STEPS;
  localparam steps_t CMO_RSP_AFTER = CMO_SEND_AFTER | RSP_STEPS | (steps_t'(1) << STEP_CMO_SEND)
      | (steps_t'(1) << STEP_CMO_COMP);

  // ---------------------------------------------------------------------------
  // Maintenance responses
  // ---------------------------------------------------------------------------

  // Each rule reads only some of the step bits.
  /* verilator lint_off UNUSEDSIGNAL */
  // The CMO response follows the write's own responses and the committed
  // write. Without a Persist step of its own (CleanSharedPersist) it also
  // waits for the subordinate's Persist.
  function automatic logic cmo_rsp_ready(steps_t pending);
    return pending[STEP_RSP_CMO] && ((pending & CMO_RSP_AFTER) == '0)
           && (pending[STEP_RSP_PERSIST] || !pending[STEP_CMO_PERSIST]);
  endfunction

  function automatic logic persist_rsp_ready(steps_t pending);
    return pending[STEP_RSP_PERSIST] && !pending[STEP_RSP_CMO] && !pending[STEP_CMO_PERSIST];
  endfunction

  // A CMO response granted after the subordinate's Persist has arrived goes
  // as CompPersist, because Comp and CompCMO never follow a Persist.
  function automatic logic cmo_rsp_folds(steps_t pending);
    return pending[STEP_RSP_CMO] && pending[STEP_RSP_PERSIST] && !pending[STEP_CMO_PERSIST];
  endfunction

  // Response of a tracker granted with neither RSP_EARLY nor RSP_LATE pending
  function automatic rsp_opcode_e cmo_rsp_opcode(steps_t pending, rsp_opcode_e cmo_op);
    if (!pending[STEP_RSP_CMO]) return RSP_PERSIST;
    if (cmo_rsp_folds(pending)) return RSP_COMP_PERSIST;
    return cmo_op;
  endfunction

  function automatic steps_t cmo_rsp_clears(steps_t pending);
    if (!pending[STEP_RSP_CMO]) return steps_t'(1) << STEP_RSP_PERSIST;
    if (cmo_rsp_folds(pending))
      return (steps_t'(1) << STEP_RSP_CMO) | (steps_t'(1) << STEP_RSP_PERSIST);
    return steps_t'(1) << STEP_RSP_CMO;
  endfunction

  function automatic logic cmo_send_ready(steps_t pending);
    return pending[STEP_CMO_SEND] && ((pending & CMO_SEND_AFTER) == '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Combined write-plus-CMO forms
  // ---------------------------------------------------------------------------

  // Each combined form runs the flow of its plain write.
  function automatic req_opcode_e plain_write_of(req_opcode_e op);
    case (op)
      REQ_WRITE_NO_SNP_FULL_CLEAN_SH, REQ_WRITE_NO_SNP_FULL_CLEAN_INV,
      REQ_WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP:
      return REQ_WRITE_NO_SNP_FULL;
      REQ_WRITE_NO_SNP_PTL_CLEAN_SH, REQ_WRITE_NO_SNP_PTL_CLEAN_INV,
      REQ_WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP:
      return REQ_WRITE_NO_SNP_PTL;
      REQ_WRITE_UNIQUE_FULL_CLEAN_SH, REQ_WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP:
      return REQ_WRITE_UNIQUE_FULL;
      REQ_WRITE_UNIQUE_PTL_CLEAN_SH, REQ_WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP:
      return REQ_WRITE_UNIQUE_PTL;
      REQ_WRITE_BACK_FULL_CLEAN_SH, REQ_WRITE_BACK_FULL_CLEAN_INV,
      REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP:
      return REQ_WRITE_BACK_FULL;
      REQ_WRITE_CLEAN_FULL_CLEAN_SH, REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP:
      return REQ_WRITE_CLEAN_FULL;
      default: return op;
    endcase
  endfunction

  function automatic logic is_combined_form(req_opcode_e op);
    return op inside {[REQ_WRITE_NO_SNP_FULL_CLEAN_SH : REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP]};
  endfunction

  function automatic logic is_combined_persist_form(req_opcode_e op);
    return op inside {REQ_WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP, REQ_WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
                      REQ_WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP, REQ_WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP,
                      REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP, REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP};
  endfunction

  // What a snoop result selects
  typedef enum logic [2:0] {
    SNP_MODE_NONE      = 3'd0,
    SNP_MODE_FALLBACK  = 3'd1,  // shared or once read: CompData from snoop data or a fetch
    SNP_MODE_UNIQUE    = 3'd2,  // unique read: dirty data goes to the requester as UD
    SNP_MODE_WRITEBACK = 3'd3,  // dirty data is written to the SLC copy or down
    SNP_MODE_MERGE     = 3'd4,  // write: snooped dirty bytes merge under requester data
    SNP_MODE_FILL      = 3'd5   // atomic miss: memory completes what the snoops left
  } snp_mode_e;

  // What a copy-back's data state selects
  typedef enum logic [1:0] {
    CB_MODE_NONE    = 2'd0,
    CB_MODE_SLC_OLD = 2'd1,  // the line was already in the SLC
    CB_MODE_SLC_NEW = 2'd2,  // a way was allocated for it at P3
    CB_MODE_MEM     = 2'd3   // no SLC way, written downstream
  } cb_mode_e;

  // ---------------------------------------------------------------------------
  // Per-tracker plan parameters
  // ---------------------------------------------------------------------------

  typedef struct packed {
    rsp_opcode_e rsp_early_op;
    rsp_opcode_e rsp_late_op;
    rsp_opcode_e rsp_cmo_op;
    resp_state_e rsp_late_resp;
    resp_err_e   rsp_err;
    resp_state_e cd_resp;
    resp_err_e   cd_err;
    snp_mode_e   snp_mode;
    cb_mode_e    cb_mode;
    logic        slc_way_valid;
    logic [10:0] slc_set;
    way_t        slc_way;
    logic        mem_rd_dmt;
    logic        fallback_dmt;
    req_opcode_e mem_wr_opcode;
    logic        mem_wr_dwt;
    logic        late_after_write;
    logic        late_after_read;
    logic        mem_rd_sep;
    logic        internal;
    // A WriteDataCancel must not drop a write that carries an invalidated
    // dirty SLC copy.
    logic        keep_write;
  } plan_t;

  // ---------------------------------------------------------------------------
  // P2 decision
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    OUT_COMMIT = 3'd0,
    OUT_WAIT   = 3'd1,
    OUT_SCRUB  = 3'd2,
    OUT_PARK   = 3'd3
  } outcome_e;

  typedef enum logic [1:0] {
    PARK_TRACKER = 2'd0,
    PARK_WB      = 2'd1,
    PARK_SF_WAY  = 2'd2,
    PARK_ATOMIC  = 2'd3
  } park_e;

  typedef struct packed {
    outcome_e outcome;
    park_e    park;
    logic     hard_error;

    // snoop filter
    logic      sf_write;
    way_t      sf_way;
    logic      sf_entry_valid;
    presence_t sf_presence;
    logic      sf_owner_valid;
    cluster_t  sf_owner;

    // SLC tags
    logic slc_hit;
    logic slc_fill;
    logic slc_set_dirty;
    logic slc_invalidate;
    logic slc_touch;
    way_t slc_way;
    logic slc_dirty;
    logic slc_sfv_set_dirty;

    // hazard record of the line
    logic rec_sf_valid;
    way_t rec_sf_way;
    logic rec_slc_valid;
    way_t rec_slc_way;

    // SF victim flow
    logic      victim;
    presence_t victim_presence;

    // dirty SLC victim to the write-back pool
    logic       wb_take;
    line_addr_t wb_addr;
    way_t       wb_way;

    // SLC data read of a hit line at P3
    logic slc_read;

    // snoop at P3
    logic     snoop;
    snp_cmd_t snp;

    // atomic slot, zero fill and exclusive monitor update at P3
    logic atomic_alloc;
    logic zero_fill;
    logic excl_load;
    logic excl_write;
    logic excl_copy_back;

    // plan of the pass's tracker
    steps_t steps;
    plan_t  plan;
  } decision_t;

  // ---------------------------------------------------------------------------
  // Request copy fields
  // ---------------------------------------------------------------------------

  // Fields of a request copy read by every store port except replay
  typedef struct packed {
    line_addr_t addr;
    node_id_t   src_id;
    txn_id_t    txn_id;
    qos_t       qos;
    logic       exp_comp_ack;
  } req_fields_t;

endpackage
