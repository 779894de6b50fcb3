// =============================================================================
// th_trk_store.sv : request copy of every tracker
// =============================================================================

module th_trk_store
  import th_pkg::*;
  import th_trk_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input node_id_t i_home_nid,

    // ---- writes
    input logic       i_alloc_valid,
    input trk_idx_t   i_alloc_trk,
    input req_flit_t  i_alloc_req,
    input logic       i_victim_valid,
    input trk_idx_t   i_victim_trk,
    input line_addr_t i_victim_addr,

    // ---- replay candidate
    input  trk_idx_t  i_rpl_trk,
    output req_flit_t o_rpl_req,

    // ---- response and CompData schedulers
    input  trk_idx_t i_rsp_trk,
    output node_id_t o_rsp_src_id,
    output txn_id_t  o_rsp_txn_id,
    output qos_t     o_rsp_qos,
    input  trk_idx_t i_dat_trk,
    output node_id_t o_dat_src_id,
    output txn_id_t  o_dat_txn_id,
    output qos_t     o_dat_qos,

    // ---- downstream and SLC data schedulers
    input  trk_idx_t   i_mem_trk,
    output line_addr_t o_mem_addr,
    output node_id_t   o_mem_src_id,
    output txn_id_t    o_mem_txn_id,
    output qos_t       o_mem_qos,
    output logic       o_mem_exp_comp_ack,
    input  trk_idx_t   i_slc_trk,
    output line_addr_t o_slc_addr,

    // ---- deferred snoops
    input  trk_idx_t   i_snp_trk,
    output line_addr_t o_snp_addr,
    output qos_t       o_snp_qos,
    output node_id_t   o_snp_src_id,
    output txn_id_t    o_snp_txn_id,

    // ---- error reports
    input  trk_idx_t         i_err_trk,
    output line_addr_t       o_err_addr,
    output node_id_t         o_err_src_id,
    input  trk_idx_t   [1:0] i_dbuf_err_trk,
    output line_addr_t [1:0] o_dbuf_err_addr
);

  localparam int unsigned N = NUM_TRACKERS;
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned FIELDS_W = $bits(req_fields_t);

  // Read ports
  localparam int unsigned PORT_RPL = 0;
  localparam int unsigned PORT_RSP = 1;
  localparam int unsigned PORT_DAT = 2;
  localparam int unsigned PORT_MEM = 3;
  localparam int unsigned PORT_SLC = 4;
  localparam int unsigned PORT_SNP = 5;
  localparam int unsigned PORT_ERR = 6;
  localparam int unsigned PORT_DBUF_ERR = 7;
  localparam int unsigned PORTS = 9;

  trk_idx_t  [PORTS-1:0] read_trk;
  req_flit_t [PORTS-1:0] entry;

  assign read_trk[PORT_RPL]        = i_rpl_trk;
  assign read_trk[PORT_RSP]        = i_rsp_trk;
  assign read_trk[PORT_DAT]        = i_dat_trk;
  assign read_trk[PORT_MEM]        = i_mem_trk;
  assign read_trk[PORT_SLC]        = i_slc_trk;
  assign read_trk[PORT_SNP]        = i_snp_trk;
  assign read_trk[PORT_ERR]        = i_err_trk;
  assign read_trk[PORT_DBUF_ERR]   = i_dbuf_err_trk[0];
  assign read_trk[PORT_DBUF_ERR+1] = i_dbuf_err_trk[1];

  if (N * REQ_FLIT_W > FLOP_LIMIT_BITS) begin : g_ram

    // -------------------------------------------------------------------------
    // Write side
    // -------------------------------------------------------------------------

    // The register files have one write port, and a request and an SF victim
    // can be written in the same cycle. Requests and victims therefore go to
    // separate copies, and a flag per tracker tells which copy holds it.
    logic        [N-1:0] victim_r;
    req_fields_t         alloc_fields;
    req_flit_t           alloc_req_r;
    line_addr_t          victim_addr_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        victim_r <= '0;
      end else begin
        if (i_alloc_valid) victim_r[i_alloc_trk] <= 1'b0;
        if (i_victim_valid) victim_r[i_victim_trk] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_alloc_valid) alloc_req_r <= i_alloc_req;
      if (i_victim_valid) victim_addr_r <= i_victim_addr;
    end

    assign alloc_fields = '{
            addr: i_alloc_req.addr[PA_W-1:LINE_OFFSET_W],
            src_id: i_alloc_req.src_id,
            txn_id: i_alloc_req.txn_id,
            qos: i_alloc_req.qos,
            exp_comp_ack: i_alloc_req.exp_comp_ack
        };

    // -------------------------------------------------------------------------
    // Copies per read port
    // -------------------------------------------------------------------------

    // A read of the tracker written in the same cycle is not sent to the
    // register file, whose output is undefined then, and is served from the
    // write data held for one cycle.
    for (genvar port = 0; port < PORTS; port++) begin : g_port
      logic       alloc_hit;
      logic       victim_hit;
      logic       alloc_hit_r;
      logic       is_victim_r;
      req_flit_t  alloc_entry;
      req_flit_t  victim_entry;
      line_addr_t victim_addr;

      assign alloc_hit  = i_alloc_valid && (i_alloc_trk == read_trk[port]);
      assign victim_hit = i_victim_valid && (i_victim_trk == read_trk[port]);

      always_ff @(posedge i_clk) begin
        alloc_hit_r <= alloc_hit;
        is_victim_r <= victim_hit || (!alloc_hit && victim_r[read_trk[port]]);
      end

      // request copy
      if (port == PORT_RPL) begin : g_request
        req_flit_t stored;

        th_ram_1r1w #(
            .DEPTH(N),
            .WIDTH(REQ_FLIT_W)
        ) u_request (
            .i_clk    (i_clk),
            .i_wr_en  (i_alloc_valid),
            .i_wr_addr(i_alloc_trk),
            .i_wr_mask('1),
            .i_wr_data(i_alloc_req),
            .i_rd_en  (!alloc_hit),
            .i_rd_addr(read_trk[port]),
            .o_rd_data(stored)
        );

        assign alloc_entry = alloc_hit_r ? alloc_req_r : stored;
      end else begin : g_fields
        req_fields_t stored;
        req_fields_t fields;

        th_ram_1r1w #(
            .DEPTH(N),
            .WIDTH(FIELDS_W)
        ) u_fields (
            .i_clk    (i_clk),
            .i_wr_en  (i_alloc_valid),
            .i_wr_addr(i_alloc_trk),
            .i_wr_mask('1),
            .i_wr_data(alloc_fields),
            .i_rd_en  (!alloc_hit),
            .i_rd_addr(read_trk[port]),
            .o_rd_data(stored)
        );

        always_comb begin
          fields = stored;
          if (alloc_hit_r) begin
            fields.addr         = alloc_req_r.addr[PA_W-1:LINE_OFFSET_W];
            fields.src_id       = alloc_req_r.src_id;
            fields.txn_id       = alloc_req_r.txn_id;
            fields.qos          = alloc_req_r.qos;
            fields.exp_comp_ack = alloc_req_r.exp_comp_ack;
          end
          alloc_entry              = '0;
          alloc_entry.addr         = {fields.addr, LINE_OFFSET_W'(0)};
          alloc_entry.src_id       = fields.src_id;
          alloc_entry.txn_id       = fields.txn_id;
          alloc_entry.qos          = fields.qos;
          alloc_entry.exp_comp_ack = fields.exp_comp_ack;
        end
      end

      // victim line copy, left out where only the requester is read
      if (port == PORT_RSP || port == PORT_DAT) begin : g_no_victim_addr
        assign victim_addr = '0;
      end else begin : g_victim_addr
        line_addr_t stored;
        logic       victim_hit_r;

        always_ff @(posedge i_clk) begin
          victim_hit_r <= victim_hit;
        end

        th_ram_1r1w #(
            .DEPTH(N),
            .WIDTH(LINE_ADDR_W)
        ) u_victim (
            .i_clk    (i_clk),
            .i_wr_en  (i_victim_valid),
            .i_wr_addr(i_victim_trk),
            .i_wr_mask('1),
            .i_wr_data(i_victim_addr),
            .i_rd_en  (!victim_hit),
            .i_rd_addr(read_trk[port]),
            .o_rd_data(stored)
        );

        assign victim_addr = victim_hit_r ? victim_addr_r : stored;
      end

      always_comb begin
        victim_entry        = '0;
        victim_entry.src_id = i_home_nid;
        victim_entry.qos    = SLICE_FLOW_QOS;
        victim_entry.addr   = {victim_addr, LINE_OFFSET_W'(0)};
      end

      assign entry[port] = is_victim_r ? victim_entry : alloc_entry;
    end

  end else begin : g_flops

    // -------------------------------------------------------------------------
    // Flop array
    // -------------------------------------------------------------------------

    req_flit_t [N-1:0] req_r;
    req_flit_t [PORTS-1:0] entry_r;

    always_ff @(posedge i_clk) begin
      if (i_alloc_valid) req_r[i_alloc_trk] <= i_alloc_req;
      if (i_victim_valid) begin
        req_r[i_victim_trk]        <= '0;
        req_r[i_victim_trk].src_id <= i_home_nid;
        req_r[i_victim_trk].qos    <= SLICE_FLOW_QOS;
        req_r[i_victim_trk].addr   <= {i_victim_addr, LINE_OFFSET_W'(0)};
      end
    end

    // Every port is read in every cycle and registered, so its index is
    // presented one cycle before the fields are used.
    always_ff @(posedge i_clk) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        entry_r[port] <= req_r[read_trk[port]];
      end
    end

    assign entry = entry_r;

  end

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------

  assign o_rpl_req          = entry[PORT_RPL];

  assign o_rsp_src_id       = entry[PORT_RSP].src_id;
  assign o_rsp_txn_id       = entry[PORT_RSP].txn_id;
  assign o_rsp_qos          = entry[PORT_RSP].qos;

  assign o_dat_src_id       = entry[PORT_DAT].src_id;
  assign o_dat_txn_id       = entry[PORT_DAT].txn_id;
  assign o_dat_qos          = entry[PORT_DAT].qos;

  assign o_mem_addr         = entry[PORT_MEM].addr[PA_W-1:LINE_OFFSET_W];
  assign o_mem_src_id       = entry[PORT_MEM].src_id;
  assign o_mem_txn_id       = entry[PORT_MEM].txn_id;
  assign o_mem_qos          = entry[PORT_MEM].qos;
  assign o_mem_exp_comp_ack = entry[PORT_MEM].exp_comp_ack;

  assign o_slc_addr         = entry[PORT_SLC].addr[PA_W-1:LINE_OFFSET_W];

  assign o_snp_addr         = entry[PORT_SNP].addr[PA_W-1:LINE_OFFSET_W];
  assign o_snp_qos          = entry[PORT_SNP].qos;
  assign o_snp_src_id       = entry[PORT_SNP].src_id;
  assign o_snp_txn_id       = entry[PORT_SNP].txn_id;

  assign o_err_addr         = entry[PORT_ERR].addr[PA_W-1:LINE_OFFSET_W];
  assign o_err_src_id       = entry[PORT_ERR].src_id;

  for (genvar port = 0; port < 2; port++) begin : g_dbuf_err
    assign o_dbuf_err_addr[port] = entry[PORT_DBUF_ERR+port].addr[PA_W-1:LINE_OFFSET_W];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_write_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid && i_victim_valid |-> i_alloc_trk != i_victim_trk)
  else $error("th_trk_store: tracker %0d allocated and taken as a victim at once", i_alloc_trk);
`endif

endmodule
