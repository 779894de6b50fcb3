// =============================================================================
// th_trk_decide.sv : main pipeline P2 decision table
// =============================================================================

module th_trk_decide
  import th_pkg::*;
  import th_trk_pkg::*;
#(
    parameter int unsigned SF_SETS  = FULL_SF_SETS,
    parameter int unsigned SLC_SETS = FULL_SLC_SETS
) (
    input node_id_t i_home_nid,

    // pass
    input trk_idx_t  i_trk,
    /* verilator lint_off UNUSEDSIGNAL */
    input req_flit_t i_req,
    input cfg_t      i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_replay_flag,
    input logic      i_rsv_valid,
    input trk_idx_t  i_rsv_trk,

    // snoop filter
    input logic       i_sf_hit,
    input way_t       i_sf_hit_way,
    input presence_t  i_sf_presence,
    input logic       i_sf_owner_valid,
    input cluster_t   i_sf_owner,
    input logic       i_sf_err,
    input logic       i_sf_alloc_avail,
    input way_t       i_sf_alloc_way,
    input logic       i_sf_victim_valid,
    input line_addr_t i_sf_victim_addr,
    input presence_t  i_sf_victim_presence,

    // SLC
    input logic       i_slc_hit,
    input way_t       i_slc_hit_way,
    input logic       i_slc_hit_dirty,
    input logic       i_slc_err,
    input logic       i_slc_alloc_avail,
    input way_t       i_slc_alloc_way,
    input logic       i_slc_victim_valid,
    input logic       i_slc_victim_dirty,
    input line_addr_t i_slc_victim_addr,

    // hazard and exclusives
    input logic i_hz_match,
    input logic i_hz_own,
    input logic i_excl_pass,
    input logic i_atomic_slot_avail,

    // resources
    input logic     i_int_avail,
    input trk_idx_t i_int_trk,
    input logic     i_tracker_list_busy,
    input logic     i_wb_avail,
    input logic     i_wb_list_busy,

    // set/way maintenance pass
    input logic       i_maint,
    input maint_op_e  i_maint_op,
    input way_t       i_maint_way,
    input logic       i_maint_way_valid,
    input logic       i_maint_way_dirty,
    input line_addr_t i_maint_way_addr,
    input logic       i_maint_way_locked,

    output decision_t o_dec,
    output logic      o_int_take,
    output trk_idx_t  o_victim_trk
);

  // ---------------------------------------------------------------------------
  // Request class
  // ---------------------------------------------------------------------------

  req_opcode_e op;
  logic        excl_fail_read;
  cluster_t    src;
  presence_t   src_bit;
  presence_t   others;
  logic        owner_other;
  logic        only_owner;
  logic        lost_copy;
  line_addr_t  line;

  logic        is_shared_read;
  logic        is_unique_read;
  logic        is_once_read;
  logic        is_no_snp_read;
  logic        any_read;
  logic        is_write;
  logic        is_write_full;
  logic        is_zero;
  logic        is_stash_write;
  logic        is_no_snp_write;
  logic        is_atomic_op;
  logic        is_excl_store;
  logic        excl_fail;
  logic        no_direct;
  logic        any_copy_back;
  logic        is_copy_back_full;
  logic        is_clean_unique;
  logic        is_make_unique;
  logic        is_evict;
  logic        is_stash_once;
  logic        is_cmo;
  logic        is_persist_cmo;
  logic        is_combined;
  logic        is_combined_persist;
  logic        is_clean_inv_back;
  logic        is_clean_sh_back;
  logic        line_lost;

  // A failing exclusive MakeReadUnique runs as a ReadShared, and a combined
  // write-plus-CMO runs the flow of its plain write.
  assign excl_fail_read = (i_req.opcode == REQ_MAKE_READ_UNIQUE) && i_req.excl && !i_excl_pass;
  assign op = excl_fail_read ? REQ_READ_SHARED : plain_write_of(i_req.opcode);
  assign src = i_req.src_id[CLUSTER_W-1:0];
  assign src_bit = presence_t'(1) << src;
  assign line = i_req.addr[PA_W-1:LINE_OFFSET_W];
  assign others = i_sf_hit ? (i_sf_presence & ~src_bit) : '0;

  assign owner_other = i_sf_hit && i_sf_owner_valid && (i_sf_owner != src)
                       && i_sf_presence[i_sf_owner];
  assign only_owner = owner_other && (others == (presence_t'(1) << i_sf_owner));
  assign lost_copy = !(i_sf_hit && i_sf_presence[src]);

  assign is_shared_read = op inside {REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_SHARED};
  assign is_unique_read = op inside {REQ_READ_UNIQUE, REQ_READ_PREFER_UNIQUE, REQ_MAKE_READ_UNIQUE};
  assign is_once_read    = op inside {REQ_READ_ONCE, REQ_READ_ONCE_CLEAN_INVALID,
                                      REQ_READ_ONCE_MAKE_INVALID};
  assign is_no_snp_read = op == REQ_READ_NO_SNP;
  assign any_read = is_shared_read || is_unique_read || is_once_read || is_no_snp_read;
  assign is_write        = op inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL,
                                      REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL,
                                      REQ_WRITE_NO_SNP_ZERO, REQ_WRITE_UNIQUE_ZERO,
                                      REQ_WRITE_UNIQUE_FULL_STASH};
  assign is_write_full   = op inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_NO_SNP_FULL,
                                      REQ_WRITE_NO_SNP_ZERO, REQ_WRITE_UNIQUE_ZERO,
                                      REQ_WRITE_UNIQUE_FULL_STASH};
  assign is_zero = op inside {REQ_WRITE_NO_SNP_ZERO, REQ_WRITE_UNIQUE_ZERO};
  assign is_stash_write = op == REQ_WRITE_UNIQUE_FULL_STASH;
  assign is_no_snp_write = op inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL,
                                      REQ_WRITE_NO_SNP_ZERO};
  assign is_atomic_op = is_atomic(op);

  // Exclusive stores: CleanUnique and MakeReadUnique decide on the SF,
  // WriteNoSnp on the LPID monitor. th_excl gives the result for both.
  assign is_excl_store = i_req.excl && !is_combined
                         && (op inside {REQ_CLEAN_UNIQUE, REQ_MAKE_READ_UNIQUE,
                                        REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL});
  assign excl_fail = is_excl_store && !i_excl_pass;

  // The slice itself answers EXOK, so these never use DMT, Sep or DCT.
  assign no_direct = i_req.excl && (is_no_snp_read || (op == REQ_MAKE_READ_UNIQUE));
  assign any_copy_back    = op inside {REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL,
                                      REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL};
  assign is_copy_back_full = op != REQ_WRITE_BACK_PTL;
  assign is_clean_unique = op == REQ_CLEAN_UNIQUE;
  assign is_make_unique = op == REQ_MAKE_UNIQUE;
  assign is_evict = op inside {REQ_EVICT, REQ_WRITE_EVICT_OR_EVICT};
  assign is_stash_once = op inside {REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED};
  assign is_cmo = op inside {REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID};
  assign is_persist_cmo = op inside {REQ_CLEAN_SHARED_PERSIST, REQ_CLEAN_SHARED_PERSIST_SEP};
  assign is_combined = is_combined_form(i_req.opcode);
  assign is_combined_persist = is_combined_persist_form(i_req.opcode);
  assign is_clean_inv_back = i_req.opcode == REQ_WRITE_BACK_FULL_CLEAN_INV;
  assign is_clean_sh_back = i_req.opcode inside {REQ_WRITE_BACK_FULL_CLEAN_SH,
                                                 REQ_WRITE_CLEAN_FULL_CLEAN_SH,
                                                 REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP,
                                                 REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP};

  // A snoop overtook the copy-back when the SF has dropped the requester or
  // names another owner, and that owner may now hold the line dirty.
  assign line_lost = lost_copy || owner_other;

  // ---------------------------------------------------------------------------
  // Allocation needs
  // ---------------------------------------------------------------------------

  logic sf_alloc;
  logic slc_alloc;
  logic alloc_class;
  logic alloc_flow;
  logic read_snoops;
  logic need_victim;
  logic need_wb;
  logic victim_ok;
  logic wb_ok;
  logic sfv_same_as_slcv;

  // Reads, CleanUnique and MakeUnique that miss in the SF take an entry for
  // the requester. Once reads and ReadNoSnp leave the SF unchanged.
  assign sf_alloc    = !i_sf_hit && (is_shared_read || is_unique_read || is_make_unique
                                     || (is_clean_unique && !excl_fail));
  assign need_victim = sf_alloc && i_sf_victim_valid;

  // A line that is both the SF victim and the SLC victim keeps its SLC way,
  // so the back-invalidation has one place to put dirty data.
  assign sfv_same_as_slcv = need_victim && i_slc_victim_valid
                            && (i_slc_victim_addr == i_sf_victim_addr);

  // class enable, combined forms first
  always_comb begin
    alloc_class = 1'b0;
    case (1'b1)
      is_combined: alloc_class = i_cfg.alloc_en[ALLOC_CMO] && !is_combined_persist;
      is_shared_read || is_unique_read: alloc_class = i_cfg.alloc_en[ALLOC_READ];
      is_once_read || is_no_snp_read: alloc_class = i_cfg.alloc_en[ALLOC_READ_ONCE];
      is_stash_write: alloc_class = i_cfg.alloc_en[ALLOC_STASH];
      is_write: alloc_class = i_cfg.alloc_en[ALLOC_WRITE];
      op == REQ_WRITE_EVICT_FULL: alloc_class = i_cfg.alloc_en[ALLOC_WRITE_EVICT];
      any_copy_back: alloc_class = i_cfg.alloc_en[ALLOC_COPY_BACK];
      is_atomic_op: alloc_class = i_cfg.alloc_en[ALLOC_ATOMIC];
      default: alloc_class = 1'b0;
    endcase
  end

  // A read that snoops may get its line from the owner by DCT, so the slice
  // never sees it. Only reads served from memory through the slice allocate.
  assign read_snoops = ((is_shared_read || is_once_read) && owner_other)
                       || (is_unique_read && (others != '0));

  // A sharer's clean copy-back can be newer than memory while another cluster
  // owns the line SD. It must not become a clean SLC copy, because a later
  // MakeInvalid drops the owner's data and the line then reads as memory.
  assign alloc_flow = (any_read && !read_snoops) || (is_write && !excl_fail)
                      || (any_copy_back && !lost_copy && !owner_other) || is_atomic_op;

  assign slc_alloc = alloc_flow && alloc_class && !i_slc_hit && i_slc_alloc_avail
                     && !sfv_same_as_slcv;

  assign need_wb = slc_alloc && i_slc_victim_valid && i_slc_victim_dirty;
  assign victim_ok = i_rsv_valid || (i_int_avail && !i_tracker_list_busy);
  assign wb_ok = i_wb_avail && !i_wb_list_busy;

  assign o_int_take = need_victim && !i_rsv_valid && victim_ok;
  assign o_victim_trk = i_rsv_valid ? i_rsv_trk : i_int_trk;

  // ---------------------------------------------------------------------------
  // Write and read policy terms
  // ---------------------------------------------------------------------------

  logic write_snoops;
  logic use_dwt;
  logic dmt_ok;
  logic sep_ok;

  assign write_snoops = !is_no_snp_write && (others != '0);

  // DWT needs proof that no dirty cluster data can come back: no owner other
  // than the requester and no dirty SLC copy.
  assign use_dwt = i_cfg.dwt_en && is_write && !is_zero && (i_req.order == 2'b00) && !i_req.excl
                   && !owner_other && !(i_slc_hit && i_slc_hit_dirty);

  // DMT returns UC from the subordinate, so only reads granted UC or I use it.
  assign dmt_ok = i_cfg.dmt_en && i_req.exp_comp_ack && !no_direct;
  assign sep_ok = i_cfg.dmt_en && !i_req.exp_comp_ack && !no_direct;

  // A dirty way is written down unless the command only invalidates.
  logic maint_write_back;
  assign maint_write_back = i_maint_way_valid && i_maint_way_dirty
                            && (i_maint_op != MAINT_INVALIDATE);

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  always_comb begin
    o_dec                                    = '0;
    o_dec.plan.rsp_err                       = RESP_ERR_OK;
    o_dec.plan.cd_err                        = RESP_ERR_OK;
    // a write-back chosen later by a snoop result goes down as a full or
    // partial write, by what the line buffer holds
    o_dec.plan.mem_wr_opcode                 = REQ_WRITE_NO_SNP_FULL;
    o_dec.plan.slc_set                       = '0;
    o_dec.plan.slc_set[$clog2(SLC_SETS)-1:0] = line[$clog2(SLC_SETS)-1:0];
    o_dec.snp.trk                            = i_trk;
    o_dec.snp.addr                           = line;
    o_dec.snp.qos                            = i_req.qos;
    o_dec.snp.fwd_nid                        = i_req.src_id;
    o_dec.snp.fwd_txn_id                     = i_req.txn_id;

    if (i_hz_match && !i_hz_own) begin
      // The record goes with a waiter, because the chain may empty before
      // P3, and the waiter then becomes owner with the ways it read here.
      o_dec.outcome       = OUT_WAIT;
      o_dec.rec_sf_valid  = i_sf_hit;
      o_dec.rec_sf_way    = i_sf_hit_way;
      o_dec.rec_slc_valid = i_slc_hit;
      o_dec.rec_slc_way   = i_slc_hit_way;

    end else if ((i_sf_err || i_slc_err) && !i_replay_flag) begin
      o_dec.outcome = OUT_SCRUB;

    end else if (sf_alloc && !i_sf_alloc_avail) begin
      o_dec.outcome = OUT_PARK;
      o_dec.park    = PARK_SF_WAY;

    end else if (need_victim && !victim_ok) begin
      o_dec.outcome = OUT_PARK;
      o_dec.park    = PARK_TRACKER;

    end else if (need_wb && !wb_ok) begin
      o_dec.outcome = OUT_PARK;
      o_dec.park    = PARK_WB;

    end else if (is_atomic_op && !i_atomic_slot_avail) begin
      o_dec.outcome = OUT_PARK;
      o_dec.park    = PARK_ATOMIC;

    end else begin
      o_dec.outcome            = OUT_COMMIT;
      o_dec.hard_error         = (i_sf_err || i_slc_err) && i_replay_flag;
      o_dec.slc_hit            = i_slc_hit;

      // way record of the line
      o_dec.rec_sf_valid       = i_sf_hit || sf_alloc;
      o_dec.rec_sf_way         = i_sf_hit ? i_sf_hit_way : i_sf_alloc_way;
      o_dec.rec_slc_valid      = i_slc_hit || slc_alloc;
      o_dec.rec_slc_way        = i_slc_hit ? i_slc_hit_way : i_slc_alloc_way;

      // SF entry of the line, rewritten at its own way by default
      o_dec.sf_way             = i_sf_hit ? i_sf_hit_way : i_sf_alloc_way;
      o_dec.sf_entry_valid     = 1'b1;
      o_dec.sf_presence        = i_sf_presence;
      o_dec.sf_owner_valid     = i_sf_owner_valid;
      o_dec.sf_owner           = i_sf_owner;

      // SLC copy of the line
      o_dec.slc_way            = i_slc_hit ? i_slc_hit_way : i_slc_alloc_way;
      o_dec.slc_touch          = i_slc_hit;
      o_dec.plan.slc_way_valid = i_slc_hit;
      o_dec.plan.slc_way       = i_slc_hit_way;

      // SF victim
      o_dec.victim             = need_victim;
      o_dec.victim_presence    = i_sf_victim_presence;
      o_dec.slc_sfv_set_dirty  = need_victim;

      // dirty SLC victim
      o_dec.wb_take            = need_wb;
      o_dec.wb_addr            = i_slc_victim_addr;
      o_dec.wb_way             = i_slc_alloc_way;

      if (i_req.exp_comp_ack) o_dec.steps = step_bit(STEP_COMPACK);

      // ---- reads
      if (any_read) begin
        o_dec.plan.fallback_dmt = dmt_ok && is_unique_read;
        o_dec.plan.cd_resp      = (is_once_read || is_no_snp_read) ? RESP_I : RESP_SC;

        // ReadNoSnp with Excl arms its LPID's monitor entry, and a passing
        // MakeReadUnique with Excl is an exclusive store.
        if (no_direct) o_dec.plan.cd_err = RESP_ERR_EXOK;
        o_dec.excl_load = is_no_snp_read && i_req.excl;

        if ((is_shared_read || is_once_read) && owner_other) begin
          // One snoop to the owner. A forwarding owner keeps its dirty state, so
          // the SF owner stays. Without DCT the owner hands dirty data to the
          // slice, which writes it to the SLC copy (marked dirty now) or down.
          o_dec.snoop       = 1'b1;
          o_dec.snp.targets = presence_t'(1) << i_sf_owner;
          o_dec.snp.forward = i_cfg.dct_en;
          o_dec.steps |= step_bit(STEP_SNP_WAIT);
          o_dec.plan.snp_mode = SNP_MODE_FALLBACK;
          o_dec.slc_set_dirty = i_slc_hit;
          case (op)
            REQ_READ_CLEAN: o_dec.snp.opcode = i_cfg.dct_en ? SNP_CLEAN_FWD : SNP_CLEAN;
            REQ_READ_NOT_SHARED_DIRTY:
            o_dec.snp.opcode = i_cfg.dct_en ? SNP_NOT_SHARED_DIRTY_FWD : SNP_NOT_SHARED_DIRTY;
            REQ_READ_SHARED: o_dec.snp.opcode = i_cfg.dct_en ? SNP_SHARED_FWD : SNP_SHARED;
            default: o_dec.snp.opcode = i_cfg.dct_en ? SNP_ONCE_FWD : SNP_ONCE;
          endcase
          if (is_shared_read) begin
            o_dec.sf_write       = 1'b1;
            o_dec.sf_presence    = i_sf_presence | src_bit;
            o_dec.sf_owner_valid = i_cfg.dct_en;
          end

        end else if (is_unique_read && others != '0) begin
          // Every other copy is invalidated. With DCT the lone owner forwards;
          // otherwise the data follows the snoops, UD if dirty data came back.
          o_dec.snoop       = 1'b1;
          o_dec.snp.targets = others;
          o_dec.steps |= step_bit(STEP_SNP_WAIT);
          o_dec.plan.snp_mode = SNP_MODE_UNIQUE;
          o_dec.plan.cd_resp  = RESP_UC;
          if (only_owner && i_cfg.dct_en && !no_direct) begin
            o_dec.snp.opcode  = SNP_UNIQUE_FWD;
            o_dec.snp.forward = 1'b1;
          end else begin
            o_dec.snp.opcode = SNP_UNIQUE;
          end
          o_dec.sf_write       = 1'b1;
          o_dec.sf_presence    = src_bit;
          o_dec.sf_owner_valid = 1'b1;
          o_dec.sf_owner       = src;

        end else begin
          // No snoop: data from the SLC, by DMT or Sep, or through the slice.
          if (is_shared_read || is_unique_read) begin
            o_dec.sf_write = 1'b1;
            if (is_unique_read || others == '0) begin
              o_dec.sf_presence    = src_bit;
              o_dec.sf_owner_valid = 1'b1;
              o_dec.sf_owner       = src;
              o_dec.plan.cd_resp   = RESP_UC;
            end else begin
              o_dec.sf_presence    = i_sf_presence | src_bit;
              o_dec.sf_owner_valid = 1'b0;
            end
          end
          if (i_slc_hit) begin
            o_dec.slc_read = 1'b1;
            o_dec.steps |= step_bit(STEP_SLC_DATA) | step_bit(STEP_COMPDATA);
          end else if (slc_alloc) begin
            // memory data through the slice, to the requester and the new way
            o_dec.slc_fill           = 1'b1;
            o_dec.slc_touch          = 1'b1;
            o_dec.plan.slc_way_valid = 1'b1;
            o_dec.plan.slc_way       = i_slc_alloc_way;
            o_dec.steps |= step_bit(
                STEP_MEM_RD
            ) | step_bit(
                STEP_MEM_DATA
            ) | step_bit(
                STEP_COMPDATA
            ) | step_bit(
                STEP_SLC_WR
            ) | step_bit(
                STEP_SLC_WR_DONE
            );
          end else if (o_dec.plan.cd_resp != RESP_SC && dmt_ok) begin
            o_dec.plan.mem_rd_dmt = 1'b1;
            o_dec.steps |= step_bit(STEP_MEM_RD) | step_bit(STEP_MEM_DATA);
          end else if ((is_once_read || is_no_snp_read) && sep_ok) begin
            // ReadNoSnpSep: RespSepData from the slice once the request has left
            o_dec.plan.mem_rd_dmt      = 1'b1;
            o_dec.plan.mem_rd_sep      = 1'b1;
            o_dec.plan.rsp_late_op     = RSP_RESP_SEP_DATA;
            o_dec.plan.rsp_late_resp   = RESP_I;
            o_dec.plan.late_after_read = 1'b1;
            o_dec.steps |= step_bit(
                STEP_MEM_RD
            ) | step_bit(
                STEP_MEM_DATA
            ) | step_bit(
                STEP_RSP_LATE
            );
          end else begin
            o_dec.steps |= step_bit(STEP_MEM_RD) | step_bit(STEP_MEM_DATA) | step_bit(STEP_COMPDATA);
          end
        end
      end

      // ---- WriteUnique and WriteNoSnp, full, partial and zero
      if (is_write && excl_fail) begin
        // A failing exclusive store takes its data and drops it.
        o_dec.plan.rsp_early_op = RSP_COMP_DBID_RESP;
        o_dec.steps |= step_bit(STEP_RSP_EARLY) | step_bit(STEP_WDATA);

      end else if (is_write) begin
        o_dec.sf_write           = i_sf_hit && !is_no_snp_write;
        o_dec.sf_entry_valid     = 1'b0;
        o_dec.sf_presence        = '0;
        o_dec.sf_owner_valid     = 1'b0;
        o_dec.slc_touch          = 1'b0;
        o_dec.plan.slc_way_valid = 1'b0;
        o_dec.plan.rsp_late_op   = RSP_COMP;
        o_dec.plan.mem_wr_opcode = is_write_full ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL;
        o_dec.excl_write         = 1'b1;
        if (is_excl_store) o_dec.plan.rsp_err = RESP_ERR_EXOK;
        if (write_snoops) begin
          o_dec.snoop       = 1'b1;
          o_dec.snp.targets = others;
          o_dec.snp.opcode  = SNP_CLEAN_INVALID;
          o_dec.steps |= step_bit(STEP_SNP_WAIT);
          o_dec.plan.snp_mode = SNP_MODE_MERGE;
        end
        if (use_dwt && !slc_alloc) begin
          // The subordinate takes the data straight from the requester and
          // its Comp closes the write.
          o_dec.slc_invalidate        = i_slc_hit;
          o_dec.plan.mem_wr_dwt       = 1'b1;
          o_dec.plan.late_after_write = 1'b1;
          o_dec.steps |= step_bit(STEP_MEM_WR) | step_bit(STEP_MEM_ACC) | step_bit(STEP_RSP_LATE);
        end else begin
          // Zero writes have no data phase: the line buffer is zero filled
          // at requester rank at P3.
          o_dec.zero_fill = is_zero;
          o_dec.steps |= step_bit(STEP_RSP_EARLY);
          if (!is_zero) o_dec.steps |= step_bit(STEP_WDATA);
          if (i_req.order != 2'b00) begin
            o_dec.plan.rsp_early_op = RSP_DBID_RESP_ORD;
            o_dec.steps |= step_bit(STEP_RSP_LATE);
          end else if (write_snoops) begin
            o_dec.plan.rsp_early_op = RSP_DBID_RESP;
            o_dec.steps |= step_bit(STEP_RSP_LATE);
          end else begin
            o_dec.plan.rsp_early_op = RSP_COMP_DBID_RESP;
          end

          if (i_slc_hit && i_slc_hit_dirty) begin
            // The dirty copy is updated in place. Partial data and snooped
            // dirty bytes merge over the copy, so it is read first. A full
            // write with no snoops replaces every byte and skips the read.
            o_dec.slc_touch          = 1'b1;
            o_dec.slc_read           = !is_zero && (!is_write_full || write_snoops);
            o_dec.plan.slc_way_valid = 1'b1;
            o_dec.steps |= step_bit(STEP_SLC_WR) | step_bit(STEP_SLC_WR_DONE);
            if (o_dec.slc_read) o_dec.steps |= step_bit(STEP_SLC_DATA);

          end else if (slc_alloc) begin
            // new way, partial data completed from memory
            o_dec.slc_fill           = 1'b1;
            o_dec.slc_dirty          = 1'b1;
            o_dec.slc_touch          = 1'b1;
            o_dec.plan.slc_way_valid = 1'b1;
            o_dec.plan.slc_way       = i_slc_alloc_way;
            o_dec.steps |= step_bit(STEP_SLC_WR) | step_bit(STEP_SLC_WR_DONE);
            if (!is_write_full) o_dec.steps |= step_bit(STEP_MEM_RD) | step_bit(STEP_MEM_DATA);

          end else begin
            // a clean SLC copy is dropped at the pass so no stale copy outlives the write
            o_dec.slc_invalidate = i_slc_hit;
            o_dec.steps |= step_bit(STEP_MEM_WR) | step_bit(STEP_MEM_ACC);
          end
        end
        // The stash snoop leaves after the last response and the line is
        // held until it is answered.
        if (is_stash_write && i_req.stash_nid_valid && is_cluster(
                i_req.stash_nid
            ) && (i_req.stash_nid != i_req.src_id)) begin
          o_dec.steps |= step_bit(STEP_STASH_SEND) | step_bit(STEP_STASH_WAIT);
        end
      end

      // ---- atomics
      if (is_atomic_op) begin
        // Every cached copy is invalidated, the requester's included, and the
        // old line is built from snoop data, the SLC copy or memory. The
        // operand goes to th_atomic, never to the line buffer.
        o_dec.atomic_alloc = 1'b1;
        o_dec.excl_write = 1'b1;
        o_dec.sf_write = i_sf_hit;
        o_dec.sf_entry_valid = 1'b0;
        o_dec.sf_presence = '0;
        o_dec.sf_owner_valid = 1'b0;
        o_dec.plan.rsp_early_op = RSP_DBID_RESP;
        o_dec.plan.cd_resp = RESP_I;
        o_dec.steps = step_bit(STEP_RSP_EARLY) | step_bit(STEP_WDATA) | step_bit(STEP_ATOMIC) |
            step_bit(STEP_ATOMIC_DONE);
        if (op inside {[REQ_ATOMIC_STORE_ADD : REQ_ATOMIC_STORE_UMIN]}) begin
          o_dec.plan.rsp_late_op      = RSP_COMP;
          o_dec.plan.rsp_late_resp    = RESP_I;
          o_dec.plan.late_after_write = 1'b1;
          o_dec.steps |= step_bit(STEP_RSP_LATE);
        end else begin
          o_dec.steps |= step_bit(STEP_COMPDATA);
        end
        if (i_sf_hit && (i_sf_presence != '0)) begin
          o_dec.snoop       = 1'b1;
          o_dec.snp.targets = i_sf_presence;
          o_dec.snp.opcode  = SNP_CLEAN_INVALID;
          o_dec.steps |= step_bit(STEP_SNP_WAIT);
        end
        if (i_slc_hit) begin
          o_dec.slc_touch          = 1'b1;
          o_dec.slc_set_dirty      = 1'b1;
          o_dec.slc_read           = 1'b1;
          o_dec.plan.slc_way_valid = 1'b1;
          o_dec.steps |= step_bit(
              STEP_SLC_DATA
          ) | step_bit(
              STEP_SLC_WR
          ) | step_bit(
              STEP_SLC_WR_DONE
          );
        end else begin
          // On a miss memory is read after the snoops, and only when they
          // did not return the whole line.
          if (i_sf_hit) o_dec.plan.snp_mode = SNP_MODE_FILL;
          else o_dec.steps |= step_bit(STEP_MEM_RD) | step_bit(STEP_MEM_DATA);
          if (slc_alloc) begin
            o_dec.slc_fill           = 1'b1;
            o_dec.slc_dirty          = 1'b1;
            o_dec.slc_touch          = 1'b1;
            o_dec.plan.slc_way_valid = 1'b1;
            o_dec.plan.slc_way       = i_slc_alloc_way;
            o_dec.steps |= step_bit(STEP_SLC_WR) | step_bit(STEP_SLC_WR_DONE);
          end else begin
            o_dec.plan.mem_wr_opcode = REQ_WRITE_NO_SNP_FULL;
            o_dec.steps |= step_bit(STEP_MEM_WR) | step_bit(STEP_MEM_ACC);
          end
        end
      end

      // ---- copy-backs
      if (any_copy_back) begin
        o_dec.excl_copy_back    = !lost_copy && (op != REQ_WRITE_EVICT_FULL);
        o_dec.plan.rsp_early_op = RSP_COMP_DBID_RESP;
        o_dec.steps             = step_bit(STEP_RSP_EARLY) | step_bit(STEP_WDATA);
        o_dec.slc_touch         = 1'b0;
        if (!lost_copy) begin
          if (op != REQ_WRITE_CLEAN_FULL) begin
            o_dec.sf_write       = 1'b1;
            o_dec.sf_presence    = i_sf_presence & ~src_bit;
            o_dec.sf_entry_valid = (i_sf_presence & ~src_bit) != '0;
            o_dec.sf_owner_valid = i_sf_owner_valid && (i_sf_owner != src);
          end
          if (i_slc_hit) begin
            o_dec.slc_set_dirty = op != REQ_WRITE_EVICT_FULL;
            o_dec.slc_touch     = 1'b1;
            o_dec.plan.cb_mode  = CB_MODE_SLC_OLD;
            o_dec.steps |= step_bit(STEP_SLC_WR) | step_bit(STEP_SLC_WR_DONE);
            if (!is_copy_back_full) begin
              o_dec.slc_read = 1'b1;
              o_dec.steps |= step_bit(STEP_SLC_DATA);
            end
          end else if (slc_alloc) begin
            // A new way is always written whole: partial data is completed
            // from memory first.
            o_dec.slc_fill           = 1'b1;
            o_dec.slc_dirty          = op != REQ_WRITE_EVICT_FULL;
            o_dec.slc_touch          = 1'b1;
            o_dec.plan.slc_way_valid = 1'b1;
            o_dec.plan.slc_way       = i_slc_alloc_way;
            o_dec.plan.cb_mode       = CB_MODE_SLC_NEW;
            o_dec.steps |= step_bit(STEP_SLC_WR) | step_bit(STEP_SLC_WR_DONE);
            if (!is_copy_back_full) begin
              o_dec.steps |= step_bit(STEP_MEM_RD) | step_bit(STEP_MEM_DATA);
            end
          end else begin
            o_dec.plan.cb_mode       = CB_MODE_MEM;
            o_dec.plan.mem_wr_opcode = REQ_WRITE_NO_SNP_FULL;
            o_dec.steps |= step_bit(STEP_MEM_WR) | step_bit(STEP_MEM_ACC);
          end
        end
      end

      // ---- CleanUnique and MakeUnique
      if (is_clean_unique && excl_fail) begin
        // A failing exclusive CleanUnique changes nothing.
        o_dec.plan.rsp_late_op   = RSP_COMP;
        o_dec.plan.rsp_late_resp = RESP_I;
        o_dec.steps |= step_bit(STEP_RSP_LATE);

      end else if (is_clean_unique || is_make_unique) begin
        if (is_excl_store) o_dec.plan.rsp_err = RESP_ERR_EXOK;
        o_dec.sf_write              = 1'b1;
        o_dec.sf_presence           = src_bit;
        o_dec.sf_owner_valid        = 1'b1;
        o_dec.sf_owner              = src;
        o_dec.plan.rsp_late_op      = RSP_COMP;
        o_dec.plan.rsp_late_resp    = RESP_UC;
        o_dec.plan.late_after_write = 1'b1;
        o_dec.steps |= step_bit(STEP_RSP_LATE);
        if (others != '0) begin
          o_dec.snoop       = 1'b1;
          o_dec.snp.targets = others;
          o_dec.snp.opcode  = is_make_unique ? SNP_MAKE_INVALID : SNP_CLEAN_INVALID;
          o_dec.steps |= step_bit(STEP_SNP_WAIT);
          o_dec.plan.snp_mode = is_make_unique ? SNP_MODE_NONE : SNP_MODE_WRITEBACK;
          o_dec.slc_set_dirty = i_slc_hit && is_clean_unique;
        end
      end

      // ---- Evict and WriteEvictOrEvict
      if (is_evict) begin
        o_dec.sf_write           = !lost_copy;
        o_dec.sf_presence        = i_sf_presence & ~src_bit;
        o_dec.sf_entry_valid     = (i_sf_presence & ~src_bit) != '0;
        o_dec.sf_owner_valid     = i_sf_owner_valid && (i_sf_owner != src);
        o_dec.slc_touch          = 1'b0;
        o_dec.plan.rsp_late_op   = RSP_COMP;
        o_dec.plan.rsp_late_resp = RESP_I;
        o_dec.steps |= step_bit(STEP_RSP_LATE);
      end

      // ---- StashOnceUnique and StashOnceShared
      if (is_stash_once) begin
        o_dec.slc_touch          = 1'b0;
        o_dec.plan.rsp_late_op   = RSP_COMP;
        o_dec.plan.rsp_late_resp = RESP_I;
        o_dec.steps |= step_bit(STEP_RSP_LATE);
        if (i_req.stash_nid_valid && is_cluster(
                i_req.stash_nid
            ) && (i_req.stash_nid != i_req.src_id)) begin
          o_dec.snoop       = 1'b1;
          o_dec.snp.targets = presence_t'(1) << i_req.stash_nid[CLUSTER_W-1:0];
          o_dec.snp.opcode  = (op == REQ_STASH_ONCE_UNIQUE) ? SNP_STASH_UNIQUE : SNP_STASH_SHARED;
          o_dec.steps |= step_bit(STEP_SNP_WAIT);
        end
      end

      // ---- CleanShared, CleanInvalid and MakeInvalid
      if (is_cmo) begin
        o_dec.plan.rsp_late_op      = RSP_COMP;
        o_dec.plan.rsp_late_resp    = RESP_I;
        o_dec.plan.late_after_write = 1'b1;
        o_dec.steps |= step_bit(STEP_RSP_LATE);
        o_dec.slc_touch = 1'b0;
        if (op != REQ_CLEAN_SHARED) begin
          o_dec.sf_write       = i_sf_hit;
          o_dec.sf_entry_valid = 1'b0;
          o_dec.sf_presence    = '0;
          o_dec.sf_owner_valid = 1'b0;
        end
        if (others != '0) begin
          o_dec.snoop       = 1'b1;
          o_dec.snp.targets = others;
          o_dec.steps |= step_bit(STEP_SNP_WAIT);
          case (op)
            REQ_CLEAN_SHARED:  o_dec.snp.opcode = SNP_CLEAN_SHARED;
            REQ_CLEAN_INVALID: o_dec.snp.opcode = SNP_CLEAN_INVALID;
            default:           o_dec.snp.opcode = SNP_MAKE_INVALID;
          endcase
          o_dec.plan.snp_mode = (op == REQ_MAKE_INVALID) ? SNP_MODE_NONE : SNP_MODE_WRITEBACK;
          o_dec.slc_set_dirty = i_slc_hit && (op != REQ_MAKE_INVALID);
        end
      end

      // ---- CleanSharedPersist and CleanSharedPersistSep
      if (is_persist_cmo) begin
        o_dec.slc_touch = 1'b0;
        if (others != '0) begin
          o_dec.snoop       = 1'b1;
          o_dec.snp.targets = others;
          o_dec.snp.opcode  = SNP_CLEAN_SHARED;
          o_dec.steps |= step_bit(STEP_SNP_WAIT);
          o_dec.plan.snp_mode = SNP_MODE_WRITEBACK;
        end
      end

      // ---- WriteBackFullCleanInv
      // Every other copy is invalidated. Snooped dirty data goes where the
      // copy-back data goes, and the copy-back data then always writes,
      // because a clean or I state must not drop the owner's dirty bytes.
      if (is_clean_inv_back) begin
        o_dec.sf_write       = i_sf_hit;
        o_dec.sf_entry_valid = 1'b0;
        o_dec.sf_presence    = '0;
        o_dec.sf_owner_valid = 1'b0;
        if (others != '0) begin
          o_dec.snoop       = 1'b1;
          o_dec.snp.targets = others;
          o_dec.snp.opcode  = SNP_CLEAN_INVALID;
          o_dec.steps |= step_bit(STEP_SNP_WAIT);
          o_dec.plan.snp_mode = SNP_MODE_WRITEBACK;
          o_dec.slc_set_dirty = i_slc_hit;
          if (owner_other) o_dec.plan.cb_mode = CB_MODE_NONE;
        end
      end

      // ---- CleanSh part of a copy-back that lost its line
      // The part runs as CleanShared. The copy-back's own write is dropped
      // here, because its data (I or clean) would otherwise cancel the write
      // of snooped dirty data that arrived first.
      if (is_clean_sh_back && line_lost) begin
        o_dec.plan.cb_mode = CB_MODE_NONE;
        o_dec.steps &= ~WRITE_STEPS;
        if (others != '0) begin
          o_dec.snoop       = 1'b1;
          o_dec.snp.targets = others;
          o_dec.snp.opcode  = SNP_CLEAN_SHARED;
          o_dec.steps |= step_bit(STEP_SNP_WAIT);
          o_dec.plan.snp_mode = SNP_MODE_WRITEBACK;
          o_dec.slc_set_dirty = i_slc_hit;
        end
      end

      // ---- persist forms
      // The SLC copy is dropped at the pass and every dirty byte goes down,
      // a dirty copy by way of the line buffer. CleanSharedPersistSep follows
      // once every write is accepted.
      if (is_persist_cmo || is_combined_persist) begin
        o_dec.slc_touch          = 1'b0;
        o_dec.slc_set_dirty      = 1'b0;
        o_dec.slc_invalidate     = i_slc_hit;
        o_dec.plan.slc_way_valid = 1'b0;
        o_dec.steps &= ~(step_bit(STEP_SLC_WR) | step_bit(STEP_SLC_WR_DONE));
        if (i_slc_hit && i_slc_hit_dirty) begin
          o_dec.slc_read        = 1'b1;
          o_dec.plan.cb_mode    = CB_MODE_NONE;
          o_dec.plan.keep_write = 1'b1;
          o_dec.steps |= step_bit(STEP_SLC_DATA) | step_bit(STEP_MEM_WR) | step_bit(STEP_MEM_ACC);
        end else if (o_dec.plan.cb_mode == CB_MODE_SLC_OLD) begin
          o_dec.plan.cb_mode = CB_MODE_MEM;
          o_dec.steps |= step_bit(STEP_MEM_WR) | step_bit(STEP_MEM_ACC);
        end
        o_dec.plan.rsp_cmo_op = is_persist_cmo ? RSP_COMP : RSP_COMP_CMO;
        o_dec.steps |= step_bit(
            STEP_CMO_SEND
        ) | step_bit(
            STEP_CMO_COMP
        ) | step_bit(
            STEP_CMO_PERSIST
        ) | step_bit(
            STEP_RSP_CMO
        );
        if (op != REQ_CLEAN_SHARED_PERSIST) o_dec.steps |= step_bit(STEP_RSP_PERSIST);
      end

      // ---- CleanSh and CleanInv parts of combined writes
      if (is_combined && !is_combined_persist) begin
        o_dec.plan.rsp_cmo_op = RSP_COMP_CMO;
        o_dec.steps |= step_bit(STEP_RSP_CMO);
      end

      // Every snoop that does not forward carries DoNotGoToSD, so an owner
      // always hands its dirty data to the slice.
      o_dec.snp.do_not_goto_sd = !o_dec.snp.forward;

      // victim snoop (a pass that allocates an SF entry never snoops itself)
      if (need_victim) begin
        o_dec.snoop              = 1'b1;
        o_dec.snp.trk            = o_victim_trk;
        o_dec.snp.opcode         = SNP_CLEAN_INVALID;
        o_dec.snp.targets        = i_sf_victim_presence;
        o_dec.snp.addr           = i_sf_victim_addr;
        o_dec.snp.forward        = 1'b0;
        o_dec.snp.do_not_goto_sd = 1'b1;
        o_dec.snp.qos            = SLICE_FLOW_QOS;
        o_dec.snp.fwd_nid        = i_home_nid;
        o_dec.snp.fwd_txn_id     = '0;
      end
    end

    // ---- set/way maintenance
    // The pass address names only the SLC set, so none of the request
    // decision above applies to it.
    if (i_maint) begin
      o_dec         = '0;
      o_dec.slc_way = i_maint_way;
      // An invalid way finishes even when locked. Tags change only at P3, so
      // there is nothing in it that a flow in flight could still make valid.
      if ((i_sf_err || i_slc_err) && !i_replay_flag) begin
        o_dec.outcome = OUT_SCRUB;
      end else if (!i_maint_way_valid) begin
        o_dec.outcome = OUT_COMMIT;
      end else if (i_maint_way_locked) begin
        o_dec.outcome = OUT_WAIT;
      end else if (maint_write_back && !wb_ok) begin
        o_dec.outcome = OUT_PARK;
        o_dec.park    = PARK_WB;
      end else begin
        o_dec.outcome        = OUT_COMMIT;
        o_dec.slc_invalidate = i_maint_way_valid && (i_maint_op != MAINT_CLEAN);
        o_dec.wb_take        = maint_write_back;
        o_dec.wb_addr        = i_maint_way_addr;
        o_dec.wb_way         = i_maint_way;
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{SF_SETS};

endmodule
