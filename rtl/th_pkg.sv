// =============================================================================
// th_pkg.sv : slice-wide parameters, flit layouts and opcodes
// =============================================================================

package th_pkg;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------

  localparam int unsigned NUM_CLUSTERS = 32;
  localparam int unsigned CLUSTER_W = 5;
  localparam int unsigned PA_W = 48;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = PA_W - LINE_OFFSET_W;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_BITS = 512;
  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned WORDS_PER_LINE = 8;
  localparam int unsigned WAY_W = 4;

  // full build
  localparam int unsigned FULL_SLC_SETS = 2048;
  localparam int unsigned FULL_SF_SETS = 4096;
  localparam int unsigned FULL_NUM_TRACKERS = 128;
  localparam int unsigned FULL_INTERNAL_TRACKERS = 16;
  localparam int unsigned FULL_WB_ENTRIES = 32;

  // reduced build (make pnr)
  localparam int unsigned RED_SLC_SETS = 256;
  localparam int unsigned RED_SF_SETS = 512;
  localparam int unsigned RED_NUM_TRACKERS = 32;
  localparam int unsigned RED_INTERNAL_TRACKERS = 4;
  localparam int unsigned RED_WB_ENTRIES = 16;

  // common to both builds
  localparam int unsigned SLC_WAYS = 16;
  localparam int unsigned SF_WAYS = 16;
  localparam int unsigned MEM_OUTSTANDING = 64;
  localparam int unsigned TAG_BANKS = 4;
  localparam int unsigned DATA_BANKS = 16;
  localparam int unsigned LINK_RX_DEPTH = 8;
  localparam int unsigned LINK_TX_CREDITS = 15;
  localparam int unsigned ATOMIC_SLOTS = 16;
  localparam int unsigned EXCL_LPIDS = 64;

  // Index types are sized for the full build. The reduced build uses the
  // low values only.
  localparam int unsigned TRK_W = 7;
  localparam int unsigned MEM_IDX_W = 6;
  localparam int unsigned WB_IDX_W = 5;
  localparam int unsigned SLOT_W = 4;

  // Tag width of a set-associative array indexed by the low line-address bits
  function automatic int unsigned tag_width(int unsigned sets);
    return LINE_ADDR_W - $clog2(sets);
  endfunction

  // ---------------------------------------------------------------------------
  // Node IDs
  // ---------------------------------------------------------------------------

  localparam int unsigned NODE_W = 7;
  localparam logic [NODE_W-1:0] NODE_HOME_BASE = 7'd32;
  localparam logic [NODE_W-1:0] NODE_DDR_BASE = 7'd48;
  localparam logic [NODE_W-1:0] NODE_PMEM_BASE = 7'd56;
  localparam int unsigned NUM_DDR = 8;
  localparam int unsigned NUM_PMEM = 2;

  function automatic logic is_cluster(logic [NODE_W-1:0] node);
    return node < 7'(NUM_CLUSTERS);
  endfunction

  function automatic logic is_subordinate(logic [NODE_W-1:0] node);
    return (node >= NODE_DDR_BASE) && (node < NODE_PMEM_BASE + 7'(NUM_PMEM));
  endfunction

  // ---------------------------------------------------------------------------
  // Field widths and special values
  // ---------------------------------------------------------------------------

  localparam int unsigned TXN_W = 8;
  localparam int unsigned QOS_W = 4;
  localparam int unsigned LPID_W = 6;
  localparam int unsigned PGROUP_W = 2;
  localparam int unsigned NUM_PGROUPS = 4;
  localparam int unsigned NUM_QOS_CLASSES = 4;
  localparam logic [QOS_W-1:0] SLICE_FLOW_QOS = '1;

  // Transaction ID spaces. DBIDs below NUM_TRACKERS are tracker indices,
  // downstream TxnIDs are MEM_TXN_BASE plus the downstream-table index (so a
  // DMT CompAck, which carries the subordinate's DBID, finds th_mem), and the
  // error responder hands out ERR_DBID. A slice-bound downstream request
  // names its tracker in ReturnTxnID, or WB_TXN_BASE plus its write-back entry.
  localparam logic [TXN_W-1:0] MEM_TXN_BASE = 8'h80;
  localparam logic [TXN_W-1:0] WB_TXN_BASE = 8'hC0;
  localparam logic [TXN_W-1:0] ERR_DBID = 8'hFF;

  // Cycles the error responder waits for write data it is owed
  localparam int unsigned ERR_DATA_TIMEOUT_CYCLES = 1024;

  typedef logic [NODE_W-1:0] node_id_t;
  typedef logic [TXN_W-1:0] txn_id_t;
  typedef logic [QOS_W-1:0] qos_t;
  typedef logic [LPID_W-1:0] lpid_t;
  typedef logic [PGROUP_W-1:0] pgroup_t;
  typedef logic [PA_W-1:0] pa_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [CLUSTER_W-1:0] cluster_t;
  typedef logic [NUM_CLUSTERS-1:0] presence_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [TRK_W-1:0] trk_idx_t;
  typedef logic [MEM_IDX_W-1:0] mem_idx_t;
  typedef logic [WB_IDX_W-1:0] wb_idx_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_be_t;
  typedef logic [WORDS_PER_LINE-1:0] line_poison_t;

  // ---------------------------------------------------------------------------
  // Request opcodes
  // ---------------------------------------------------------------------------

  typedef enum logic [6:0] {
    // reads
    REQ_READ_NO_SNP                        = 7'h00,
    REQ_READ_ONCE                          = 7'h01,
    REQ_READ_ONCE_CLEAN_INVALID            = 7'h02,
    REQ_READ_ONCE_MAKE_INVALID             = 7'h03,
    REQ_READ_CLEAN                         = 7'h04,
    REQ_READ_NOT_SHARED_DIRTY              = 7'h05,
    REQ_READ_SHARED                        = 7'h06,
    REQ_READ_UNIQUE                        = 7'h07,
    REQ_READ_PREFER_UNIQUE                 = 7'h08,
    REQ_MAKE_READ_UNIQUE                   = 7'h09,
    REQ_READ_NO_SNP_SEP                    = 7'h0A,
    // dataless
    REQ_CLEAN_UNIQUE                       = 7'h10,
    REQ_MAKE_UNIQUE                        = 7'h11,
    REQ_EVICT                              = 7'h12,
    REQ_STASH_ONCE_UNIQUE                  = 7'h13,
    REQ_STASH_ONCE_SHARED                  = 7'h14,
    // cache maintenance
    REQ_CLEAN_SHARED                       = 7'h18,
    REQ_CLEAN_SHARED_PERSIST               = 7'h19,
    REQ_CLEAN_SHARED_PERSIST_SEP           = 7'h1A,
    REQ_CLEAN_INVALID                      = 7'h1B,
    REQ_MAKE_INVALID                       = 7'h1C,
    // immediate writes
    REQ_WRITE_NO_SNP_PTL                   = 7'h20,
    REQ_WRITE_NO_SNP_FULL                  = 7'h21,
    REQ_WRITE_UNIQUE_PTL                   = 7'h22,
    REQ_WRITE_UNIQUE_FULL                  = 7'h23,
    REQ_WRITE_NO_SNP_ZERO                  = 7'h24,
    REQ_WRITE_UNIQUE_ZERO                  = 7'h25,
    REQ_WRITE_UNIQUE_FULL_STASH            = 7'h26,
    // copy-backs
    REQ_WRITE_BACK_PTL                     = 7'h28,
    REQ_WRITE_BACK_FULL                    = 7'h29,
    REQ_WRITE_CLEAN_FULL                   = 7'h2A,
    REQ_WRITE_EVICT_FULL                   = 7'h2B,
    REQ_WRITE_EVICT_OR_EVICT               = 7'h2C,
    // combined write and CMO
    REQ_WRITE_NO_SNP_FULL_CLEAN_SH         = 7'h30,
    REQ_WRITE_NO_SNP_FULL_CLEAN_INV        = 7'h31,
    REQ_WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP = 7'h32,
    REQ_WRITE_NO_SNP_PTL_CLEAN_SH          = 7'h33,
    REQ_WRITE_NO_SNP_PTL_CLEAN_INV         = 7'h34,
    REQ_WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP  = 7'h35,
    REQ_WRITE_UNIQUE_FULL_CLEAN_SH         = 7'h36,
    REQ_WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP = 7'h37,
    REQ_WRITE_UNIQUE_PTL_CLEAN_SH          = 7'h38,
    REQ_WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP  = 7'h39,
    REQ_WRITE_BACK_FULL_CLEAN_SH           = 7'h3A,
    REQ_WRITE_BACK_FULL_CLEAN_INV          = 7'h3B,
    REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP   = 7'h3C,
    REQ_WRITE_CLEAN_FULL_CLEAN_SH          = 7'h3D,
    REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP  = 7'h3E,
    // atomics, low three bits select the operation
    REQ_ATOMIC_STORE_ADD                   = 7'h40,
    REQ_ATOMIC_STORE_CLR                   = 7'h41,
    REQ_ATOMIC_STORE_EOR                   = 7'h42,
    REQ_ATOMIC_STORE_SET                   = 7'h43,
    REQ_ATOMIC_STORE_SMAX                  = 7'h44,
    REQ_ATOMIC_STORE_SMIN                  = 7'h45,
    REQ_ATOMIC_STORE_UMAX                  = 7'h46,
    REQ_ATOMIC_STORE_UMIN                  = 7'h47,
    REQ_ATOMIC_LOAD_ADD                    = 7'h48,
    REQ_ATOMIC_LOAD_CLR                    = 7'h49,
    REQ_ATOMIC_LOAD_EOR                    = 7'h4A,
    REQ_ATOMIC_LOAD_SET                    = 7'h4B,
    REQ_ATOMIC_LOAD_SMAX                   = 7'h4C,
    REQ_ATOMIC_LOAD_SMIN                   = 7'h4D,
    REQ_ATOMIC_LOAD_UMAX                   = 7'h4E,
    REQ_ATOMIC_LOAD_UMIN                   = 7'h4F,
    REQ_ATOMIC_SWAP                        = 7'h50,
    REQ_ATOMIC_COMPARE                     = 7'h51
  } req_opcode_e;

  typedef enum logic [2:0] {
    ATOMIC_ADD  = 3'd0,
    ATOMIC_CLR  = 3'd1,
    ATOMIC_EOR  = 3'd2,
    ATOMIC_SET  = 3'd3,
    ATOMIC_SMAX = 3'd4,
    ATOMIC_SMIN = 3'd5,
    ATOMIC_UMAX = 3'd6,
    ATOMIC_UMIN = 3'd7
  } atomic_op_e;

  // ---------------------------------------------------------------------------
  // Response, snoop and data opcodes
  // ---------------------------------------------------------------------------

  typedef enum logic [4:0] {
    RSP_SNP_RESP        = 5'h01,
    RSP_SNP_RESP_FWDED  = 5'h02,
    RSP_COMP_ACK        = 5'h03,
    RSP_RETRY_ACK       = 5'h04,
    RSP_COMP            = 5'h05,
    RSP_COMP_DBID_RESP  = 5'h06,
    RSP_DBID_RESP       = 5'h07,
    RSP_DBID_RESP_ORD   = 5'h08,
    RSP_PCRD_GRANT      = 5'h09,
    RSP_READ_RECEIPT    = 5'h0A,
    RSP_RESP_SEP_DATA   = 5'h0B,
    RSP_COMP_CMO        = 5'h0C,
    RSP_PERSIST         = 5'h0D,
    RSP_COMP_PERSIST    = 5'h0E,
    RSP_COMP_STASH_DONE = 5'h0F,
    RSP_STASH_DONE      = 5'h10
  } rsp_opcode_e;

  typedef enum logic [4:0] {
    SNP_SHARED               = 5'h01,
    SNP_CLEAN                = 5'h02,
    SNP_ONCE                 = 5'h03,
    SNP_NOT_SHARED_DIRTY     = 5'h04,
    SNP_UNIQUE               = 5'h05,
    SNP_PREFER_UNIQUE        = 5'h06,
    SNP_CLEAN_SHARED         = 5'h07,
    SNP_CLEAN_INVALID        = 5'h08,
    SNP_MAKE_INVALID         = 5'h09,
    SNP_SHARED_FWD           = 5'h11,
    SNP_CLEAN_FWD            = 5'h12,
    SNP_ONCE_FWD             = 5'h13,
    SNP_NOT_SHARED_DIRTY_FWD = 5'h14,
    SNP_UNIQUE_FWD           = 5'h15,
    SNP_PREFER_UNIQUE_FWD    = 5'h16,
    SNP_UNIQUE_STASH         = 5'h18,
    SNP_MAKE_INVALID_STASH   = 5'h19,
    SNP_STASH_UNIQUE         = 5'h1A,
    SNP_STASH_SHARED         = 5'h1B
  } snp_opcode_e;

  typedef enum logic [3:0] {
    DAT_COMP_DATA             = 4'h1,
    DAT_SNP_RESP_DATA         = 4'h2,
    DAT_SNP_RESP_DATA_PTL     = 4'h3,
    DAT_SNP_RESP_DATA_FWDED   = 4'h4,
    DAT_COPY_BACK_WR_DATA     = 4'h5,
    DAT_NON_COPY_BACK_WR_DATA = 4'h6,
    DAT_NCB_WR_DATA_COMP_ACK  = 4'h7,
    DAT_WRITE_DATA_CANCEL     = 4'h8,
    DAT_DATA_SEP_RESP         = 4'h9
  } dat_opcode_e;

  // ---------------------------------------------------------------------------
  // Response fields
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    RESP_ERR_OK    = 2'd0,
    RESP_ERR_EXOK  = 2'd1,
    RESP_ERR_DERR  = 2'd2,
    RESP_ERR_NDERR = 2'd3
  } resp_err_e;

  // Cache state carried in Resp. For CompData and copy-back data UC_PD means
  // UD and SD_PD means SD handed over dirty.
  typedef enum logic [2:0] {
    RESP_I     = 3'd0,
    RESP_SC    = 3'd1,
    RESP_UC    = 3'd2,
    RESP_SD    = 3'd3,
    RESP_I_PD  = 3'd4,
    RESP_SC_PD = 3'd5,
    RESP_UC_PD = 3'd6,
    RESP_SD_PD = 3'd7
  } resp_state_e;

  // Size field of REQ, log2 of the byte count
  typedef enum logic [2:0] {
    SIZE_1  = 3'd0,
    SIZE_2  = 3'd1,
    SIZE_4  = 3'd2,
    SIZE_8  = 3'd3,
    SIZE_16 = 3'd4,
    SIZE_32 = 3'd5,
    SIZE_64 = 3'd6
  } req_size_e;

  // ---------------------------------------------------------------------------
  // Flits (first field is the most significant)
  // ---------------------------------------------------------------------------

  typedef struct packed {
    node_id_t    tgt_id;
    node_id_t    src_id;
    txn_id_t     txn_id;
    node_id_t    return_nid;
    txn_id_t     return_txn_id;
    node_id_t    stash_nid;
    logic        stash_nid_valid;
    req_opcode_e opcode;
    req_size_e   size;
    pa_t         addr;
    logic        snp_attr;
    logic [1:0]  order;
    logic        pcrd_type;
    logic        allow_retry;
    logic        exp_comp_ack;
    logic        excl;
    logic        do_dwt;
    logic        mem_cacheable;
    logic        mem_allocate;
    logic        mem_device;
    logic        mem_ewa;
    lpid_t       lpid;
    qos_t        qos;
    pgroup_t     pgroup;
  } req_flit_t;

  typedef struct packed {
    node_id_t    tgt_id;
    node_id_t    src_id;
    txn_id_t     txn_id;
    rsp_opcode_e opcode;
    resp_err_e   resp_err;
    resp_state_e resp;
    resp_state_e fwd_state;
    txn_id_t     dbid;
    logic        pcrd_type;
    qos_t        qos;
  } rsp_flit_t;

  typedef struct packed {
    node_id_t    tgt_id;
    node_id_t    src_id;
    txn_id_t     txn_id;
    node_id_t    fwd_nid;
    txn_id_t     fwd_txn_id;
    snp_opcode_e opcode;
    line_addr_t  addr;
    logic        ret_to_src;
    logic        do_not_goto_sd;
    qos_t        qos;
  } snp_flit_t;

  typedef struct packed {
    node_id_t     tgt_id;
    node_id_t     src_id;
    txn_id_t      txn_id;
    node_id_t     home_nid;
    dat_opcode_e  opcode;
    resp_err_e    resp_err;
    resp_state_e  resp;
    txn_id_t      dbid;
    qos_t         qos;
    line_poison_t poison;
    line_be_t     be;
    line_data_t   data;
  } dat_flit_t;

  localparam int unsigned REQ_FLIT_W = $bits(req_flit_t);
  localparam int unsigned RSP_FLIT_W = $bits(rsp_flit_t);
  localparam int unsigned SNP_FLIT_W = $bits(snp_flit_t);
  localparam int unsigned DAT_FLIT_W = $bits(dat_flit_t);

  // ---------------------------------------------------------------------------
  // Opcode classes
  // ---------------------------------------------------------------------------

  function automatic logic is_atomic(req_opcode_e op);
    return op inside {[REQ_ATOMIC_STORE_ADD : REQ_ATOMIC_COMPARE]};
  endfunction

  function automatic logic is_copy_back(req_opcode_e op);
    return op inside {[REQ_WRITE_BACK_PTL : REQ_WRITE_EVICT_OR_EVICT],
                      REQ_WRITE_BACK_FULL_CLEAN_SH, REQ_WRITE_BACK_FULL_CLEAN_INV,
                      REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP, REQ_WRITE_CLEAN_FULL_CLEAN_SH,
                      REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP};
  endfunction

  function automatic logic is_immediate_write(req_opcode_e op);
    return op inside {[REQ_WRITE_NO_SNP_PTL : REQ_WRITE_UNIQUE_FULL_STASH],
                      [REQ_WRITE_NO_SNP_FULL_CLEAN_SH : REQ_WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP]};
  endfunction

  function automatic logic is_read(req_opcode_e op);
    return op inside {[REQ_READ_NO_SNP : REQ_READ_NO_SNP_SEP]};
  endfunction

  function automatic logic is_dataless(req_opcode_e op);
    return op inside {[REQ_CLEAN_UNIQUE : REQ_MAKE_INVALID]};
  endfunction

  function automatic logic has_write_data(req_opcode_e op);
    return is_immediate_write(op) && !(op inside {REQ_WRITE_NO_SNP_ZERO, REQ_WRITE_UNIQUE_ZERO}) ||
        is_copy_back(op) || is_atomic(op);
  endfunction

  // ---------------------------------------------------------------------------
  // Line buffer ranks, highest wins
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    RANK_MEM   = 2'd0,
    RANK_SLC   = 2'd1,
    RANK_SNOOP = 2'd2,
    RANK_REQ   = 2'd3
  } rank_e;

  // ---------------------------------------------------------------------------
  // Configuration from th_regs
  // ---------------------------------------------------------------------------

  // Allocation table rows, one enable bit per class
  typedef enum logic [2:0] {
    ALLOC_READ        = 3'd0,
    ALLOC_READ_ONCE   = 3'd1,
    ALLOC_WRITE       = 3'd2,
    ALLOC_COPY_BACK   = 3'd3,
    ALLOC_WRITE_EVICT = 3'd4,
    ALLOC_ATOMIC      = 3'd5,
    ALLOC_STASH       = 3'd6,
    ALLOC_CMO         = 3'd7
  } alloc_class_e;

  typedef struct packed {
    logic [NUM_PGROUPS-1:0][SLC_WAYS-1:0] part_mask;
    logic [7:0]                           alloc_en;
    logic                                 dct_en;
    logic                                 dmt_en;
    logic                                 dwt_en;
    logic [NUM_QOS_CLASSES-1:0][TRK_W:0]  qos_reserve;
    logic [11:0]                          retry_age_limit;
    logic [NUM_PMEM-1:0][LINE_ADDR_W-1:0] pmem_base;
    logic [NUM_PMEM-1:0][LINE_ADDR_W-1:0] pmem_limit;
    logic [1:0]                           ddr_interleave;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Error reporting to th_regs
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    ERR_NONE         = 4'h0,
    ERR_SF_TAG_CE    = 4'h1,
    ERR_SF_TAG_UE    = 4'h2,
    ERR_SLC_TAG_CE   = 4'h3,
    ERR_SLC_TAG_UE   = 4'h4,
    ERR_TAG_HARD     = 4'h5,
    ERR_SLC_DATA_CE  = 4'h6,
    ERR_SLC_DATA_UE  = 4'h7,
    ERR_WB_DATA_UE   = 4'h8,
    ERR_SUB_RESP     = 4'h9,
    ERR_WRITE_CANCEL = 4'hA,
    ERR_DWT_CANCEL   = 4'hB,
    ERR_MALFORMED    = 4'hC,
    ERR_BAD_SOURCE   = 4'hD,
    ERR_UNEXPECTED   = 4'hE,
    ERR_DATA_TIMEOUT = 4'hF
  } err_code_e;

  typedef struct packed {
    logic       valid;
    err_code_e  code;
    line_addr_t addr;
    node_id_t   src_id;
  } err_evt_t;

  // ---------------------------------------------------------------------------
  // Internal commands between units
  // ---------------------------------------------------------------------------

  // Snoop command from P3 to th_snoop. A forwarding snoop names one target.
  typedef struct packed {
    trk_idx_t    trk;
    snp_opcode_e opcode;
    presence_t   targets;
    logic        forward;
    node_id_t    fwd_nid;
    txn_id_t     fwd_txn_id;
    logic        ret_to_src;
    logic        do_not_goto_sd;
    line_addr_t  addr;
    qos_t        qos;
  } snp_cmd_t;

  // Gathered result of one tracker's snoops
  typedef struct packed {
    trk_idx_t  trk;
    logic      forwarded;
    logic      data_received;
    logic      dirty_received;
    logic      partial_dirty;
    presence_t kept_copy;
    logic      any_error;
  } snp_done_t;

  // Downstream command from a tracker to th_mem
  typedef struct packed {
    trk_idx_t    trk;
    req_opcode_e opcode;
    line_addr_t  addr;
    logic        dmt;
    logic        dwt;
    node_id_t    return_nid;
    txn_id_t     return_txn_id;
    logic        exp_comp_ack;
    qos_t        qos;
  } mem_cmd_t;

  typedef enum logic [2:0] {
    MEM_EVT_DATA         = 3'd0,
    MEM_EVT_RECEIPT      = 3'd1,
    MEM_EVT_ACCEPTED     = 3'd2,
    MEM_EVT_COMP         = 3'd3,
    MEM_EVT_COMP_CMO     = 3'd4,
    MEM_EVT_PERSIST      = 3'd5,
    MEM_EVT_COMP_ACK     = 3'd6,
    MEM_EVT_COMP_PERSIST = 3'd7
  } mem_evt_kind_e;

  // Downstream progress reported to the owning tracker, on three ports:
  // subordinate responses, subordinate read data and write data sent
  localparam int unsigned MEM_EVT_PORTS = 3;

  typedef struct packed {
    trk_idx_t      trk;
    mem_evt_kind_e kind;
    resp_err_e     resp_err;
  } mem_evt_t;

  // Line buffer write
  typedef struct packed {
    trk_idx_t     trk;
    rank_e        rank;
    line_be_t     be;
    line_poison_t poison;
    line_data_t   data;
  } dbuf_wr_t;

  // SLC data array request, issued in order
  typedef struct packed {
    logic        write;
    logic        to_wb;
    trk_idx_t    trk;
    wb_idx_t     wb;
    logic [10:0] set;
    way_t        way;
  } slc_data_cmd_t;

  // Data flit to send on tx_dat. The payload is read from a line buffer or
  // from a write-back pool entry one cycle after the grant.
  typedef struct packed {
    node_id_t    tgt_id;
    txn_id_t     txn_id;
    dat_opcode_e opcode;
    resp_err_e   resp_err;
    resp_state_e resp;
    txn_id_t     dbid;
    node_id_t    home_nid;
    qos_t        qos;
    logic        from_wb;
    trk_idx_t    trk;
    wb_idx_t     wb;
    logic        use_buffer_be;
  } dat_hdr_t;

  // Event on a tracker from inbound data (write data, cancel)
  typedef struct packed {
    trk_idx_t    trk;
    dat_opcode_e opcode;
    resp_state_e resp;
    resp_err_e   resp_err;
    logic        be_empty;
    logic        be_full;
  } dat_evt_t;

  // Hazard table index: trackers first, then write-back entries
  localparam int unsigned HZ_W = TRK_W + 1;
  typedef logic [HZ_W-1:0] hz_idx_t;

  // Error sources into th_regs
  localparam int unsigned ERR_SRC_INGRESS = 0;
  localparam int unsigned ERR_SRC_SF = 1;
  localparam int unsigned ERR_SRC_SLC = 2;
  localparam int unsigned ERR_SRC_MEM = 3;
  localparam int unsigned ERR_SRC_TRACKER = 4;
  localparam int unsigned ERR_SRC_ROUTE = 5;
  localparam int unsigned ERR_SRC_DBUF = 6;
  localparam int unsigned NUM_ERR_SRC = 7;

  // Error report lanes into th_regs. Lanes 0 to 6 are the sources above, and
  // a unit that can raise several errors in one cycle has a lane for each
  // further kind, logged under its own SOURCE.
  localparam int unsigned ERR_LANE_SLC_DATA = 7;
  localparam int unsigned ERR_LANE_MEM_RSP = 8;
  localparam int unsigned ERR_LANE_MEM_DAT = 9;
  localparam int unsigned ERR_LANE_TRK_CANCEL = 10;
  localparam int unsigned ERR_LANE_DBUF_B = 11;
  localparam int unsigned ERR_LANE_ROUTE_DAT = 12;
  localparam int unsigned NUM_ERR_LANES = 13;

  function automatic int unsigned err_lane_source(int unsigned lane);
    case (lane)
      ERR_LANE_SLC_DATA: return ERR_SRC_SLC;
      ERR_LANE_MEM_RSP, ERR_LANE_MEM_DAT: return ERR_SRC_MEM;
      ERR_LANE_TRK_CANCEL: return ERR_SRC_TRACKER;
      ERR_LANE_DBUF_B: return ERR_SRC_DBUF;
      ERR_LANE_ROUTE_DAT: return ERR_SRC_ROUTE;
      default: return lane;
    endcase
  endfunction

  // Set/way maintenance operations
  typedef enum logic [1:0] {
    MAINT_CLEAN      = 2'd0,
    MAINT_INVALIDATE = 2'd1,
    MAINT_CLEAN_INV  = 2'd2
  } maint_op_e;

  // Counted events into th_regs
  localparam int unsigned CNT_REQ_ACCEPTED = 0;
  localparam int unsigned CNT_RETRY = 1;
  localparam int unsigned CNT_SLC_HIT = 2;
  localparam int unsigned CNT_SLC_MISS = 3;
  localparam int unsigned CNT_SNOOP = 4;
  localparam int unsigned CNT_SF_VICTIM = 5;
  localparam int unsigned CNT_MEM_READ = 6;
  localparam int unsigned CNT_MEM_WRITE = 7;
  localparam int unsigned NUM_CNT = 8;

endpackage
