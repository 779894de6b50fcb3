// =============================================================================
// th_tb_seq_check.sv : message sequence checker for every transaction
// =============================================================================

module th_tb_seq_check
  import th_pkg::*;
#(
    parameter int unsigned HOME_NODE    = 32,
    parameter int unsigned NODES        = 128,
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS,
    parameter int unsigned WB_ENTRIES   = FULL_WB_ENTRIES
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input longint i_cycle,

    // slice ports
    input logic                  i_rx_req_flitv,
    input logic [REQ_FLIT_W-1:0] i_rx_req_flit,
    input logic                  i_tx_req_flitv,
    input logic [REQ_FLIT_W-1:0] i_tx_req_flit,
    input logic                  i_tx_snp_flitv,
    input logic [SNP_FLIT_W-1:0] i_tx_snp_flit,
    input logic                  i_rx_rsp_flitv,
    input logic [RSP_FLIT_W-1:0] i_rx_rsp_flit,
    input logic                  i_tx_rsp_flitv,
    input logic [RSP_FLIT_W-1:0] i_tx_rsp_flit,
    input logic                  i_rx_dat_flitv,
    input logic [DAT_FLIT_W-1:0] i_rx_dat_flit,
    input logic                  i_tx_dat_flitv,
    input logic [DAT_FLIT_W-1:0] i_tx_dat_flit,

    // deliveries at the nodes, for messages that bypass the slice
    input logic                  i_node_rsp_valid[NODES],
    input logic [RSP_FLIT_W-1:0] i_node_rsp_flit [NODES],
    input logic                  i_node_dat_valid[NODES],
    input logic [DAT_FLIT_W-1:0] i_node_dat_flit [NODES]
);

  localparam node_id_t HOME = node_id_t'(HOME_NODE);
  localparam int unsigned MAX_STEPS = 24;
  localparam longint IDLE_CLOSE = 5000;

  // ---------------------------------------------------------------------------
  // Message kinds
  // ---------------------------------------------------------------------------

  // Messages as the tables name them, grouped by the nodes that exchange
  // them. A snoop answer is classed by what it carries, so a table can tell a
  // forwarded answer from a dirty or a clean one.
  typedef enum int {
    M_REQ,
    M_RETRY,
    M_COMP,
    M_CDBID,
    M_DBID,
    M_DBIDORD,
    M_RSEP,
    M_HDATA,
    M_HCMO,
    M_HPERSIST,
    M_HCPERSIST,
    M_ACK,
    M_ACKM,
    M_WDATA,
    M_WCANCEL,
    M_CBDATA,
    M_SNPSH,
    M_SNPSHF,
    M_SNPONCE,
    M_SNPONCEF,
    M_SNPUNQ,
    M_SNPUNQF,
    M_SNPCS,
    M_SNPCI,
    M_SNPMI,
    M_SNPSTASH,
    M_SRESP,
    M_SRDATA,
    M_SRDPD,
    M_SFWDED,
    M_SSTASHR,
    M_ODATA,
    M_DSREAD,
    M_DSDMT,
    M_DSSEP,
    M_DSWR,
    M_DSDWT,
    M_DSCSPS,
    M_SDATAH,
    M_SRR,
    M_SDBID,
    M_SCOMP,
    M_SCMO,
    M_SPERSIST,
    M_HDATAS,
    M_SDMT,
    M_SSEP,
    M_SDBIDR,
    M_RDATAS,
    M_RCANCELS,
    M_COUNT
  } msg_e;

  // ---------------------------------------------------------------------------
  // Legal sequences
  // ---------------------------------------------------------------------------

  // A row is one flow under one condition. Its steps are separated by ';'.
  // A step names one or more message kinds (KIND|KIND), may restrict Resp
  // (=I,SC), may carry a count (? at most one, * any, + at least one, ~ one
  // exactly when the requester set ExpCompAck, none otherwise) and may name
  // earlier steps (<STEP,STEP) whose every message it must follow. A message
  // whose kind no step names breaks the row. The ack column restricts a row to
  // requests with ExpCompAck 0 or 1.
  typedef struct {
    longint kinds;
    int     resps;
    byte    mult;
    longint preds;
  } step_t;

  typedef struct {
    string flow;
    string cond;
    int    ack;
    int    nsteps;
    step_t steps[MAX_STEPS];
    int    step_of[M_COUNT];
  } row_t;

  // ---------------------------------------------------------------------------
  // Transactions
  // ---------------------------------------------------------------------------

  typedef struct {
    msg_e   kind;
    int     resp;
    longint cycle;
    int     tracker;
  } event_t;

  typedef class mem_op_c;

  class txn_c;
    int          id;
    string       flow;
    bit          internal;
    node_id_t    requester;
    txn_id_t     txn_id;
    req_flit_t   req;
    line_addr_t  line;
    int          tracker;
    bit          tracker_known;
    bit          pending;
    int          snoop_qos;
    bit          exp_ack;
    bit          closed;
    bit          done;
    bit          nderr;
    bit          error_seen;
    bit          snooped;
    bit          released;
    int          open_snoops;
    longint      last_cycle;
    event_t      events      [$];
    int          snoop_open  [int];
    int          snoop_op    [int];
    int          mem_ids     [$];
    mem_op_c     ops         [$];
    string       expect_cond;
    presence_t   expect_snoopees;
    bit          expect_mask;
    presence_t   snoopees;
  endclass

  // One downstream request of a transaction, from its TxnID m
  class mem_op_c;
    txn_c       owner;
    msg_e       kind;
    node_id_t   sub;
    int         m;
    bit         full;
    bit         got_data;
    bit         got_receipt;
    bit         got_dbid;
    bit         got_comp;
    bit         got_ack;
    bit         sent_data;
    bit         got_cmo;
    bit         got_persist;
    int         dbid;
    txn_c       alt;
    int         next_of;
    event_t     events      [$];
  endclass

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------

  // The checker state and its functions live in one class, so that Verilator
  // compiles each function once instead of inlining it at every call.
  class seq_checker_c;
    longint now;

    string kind_names[M_COUNT] = '{
        "REQ",
        "RETRY",
        "COMP",
        "CDBID",
        "DBID",
        "DBIDORD",
        "RSEP",
        "HDATA",
        "HCMO",
        "HPERSIST",
        "HCPERSIST",
        "ACK",
        "ACKM",
        "WDATA",
        "WCANCEL",
        "CBDATA",
        "SNPSH",
        "SNPSHF",
        "SNPONCE",
        "SNPONCEF",
        "SNPUNQ",
        "SNPUNQF",
        "SNPCS",
        "SNPCI",
        "SNPMI",
        "SNPSTASH",
        "SRESP",
        "SRDATA",
        "SRDPD",
        "SFWDED",
        "SSTASHR",
        "ODATA",
        "DSREAD",
        "DSDMT",
        "DSSEP",
        "DSWR",
        "DSDWT",
        "DSCSPS",
        "SDATAH",
        "SRR",
        "SDBID",
        "SCOMP",
        "SCMO",
        "SPERSIST",
        "HDATAS",
        "SDMT",
        "SSEP",
        "SDBIDR",
        "RDATAS",
        "RCANCELS"
    };


    row_t   rows     [$];
    longint flow_kinds[string];
    msg_e   answers  [int][$];
    int     table_errors = 0;
    int     kind_count = M_COUNT;
    int     line_bytes = LINE_BYTES;

    function int kind_of(string name);
      for (int k = 0; k < kind_count; k++) if (kind_names[k] == name) return k;
      return -1;
    endfunction

    function int resp_of(string name);
      case (name)
        "I", "0": return 0;
        "SC", "1": return 1;
        "UC":     return 2;
        "SD":     return 3;
        "I_PD":   return 4;
        "SC_PD":  return 5;
        "UC_PD":  return 6;
        "SD_PD":  return 7;
        default:  return -1;
      endcase
    endfunction

    function string trim(string s);
      int first;
      int last;
      first = 0;
      last  = s.len() - 1;
      while (first <= last && s.getc(first) == " ") first++;
      while (last >= first && s.getc(last) == " ") last--;
      if (last < first) return "";
      return s.substr(first, last);
    endfunction

    // Split s at every separator character.
    function void split(string s, byte sep, ref string parts[$]);
      int start;
      parts.delete();
      start = 0;
      for (int i = 0; i <= s.len(); i++) begin
        if (i == s.len() || s.getc(i) == sep) begin
          if (i > start) parts.push_back(trim(s.substr(start, i - 1)));
          else parts.push_back("");
          start = i + 1;
        end
      end
    endfunction

    function void table_fail(string flow, string cond, string msg);
      table_errors++;
      $display("ERROR seq table %s / %s: %s", flow, cond, msg);
    endfunction

    function void add(string flow, string cond, string ack, string text);
      row_t  row;
      string steps [$];
      string halves[$];
      string kinds [$];
      string resps [$];
      string preds [$];
      string left;
      row.flow   = flow;
      row.cond   = cond;
      row.ack    = (ack == "0") ? 0 : (ack == "1") ? 1 : -1;
      row.nsteps = 0;
      for (int k = 0; k < kind_count; k++) row.step_of[k] = -1;
      split(text, ";", steps);
      foreach (steps[s]) begin
        step_t step;
        byte   last;
        if (row.nsteps == MAX_STEPS) begin
          table_fail(flow, cond, "too many steps");
          break;
        end
        step.kinds = 0;
        step.resps = 0;
        step.preds = 0;
        step.mult  = "1";
        split(steps[s], "<", halves);
        left = halves[0];
        last = left.getc(left.len() - 1);
        if (last inside {"?", "*", "+", "~"}) begin
          step.mult = last;
          left      = left.substr(0, left.len() - 2);
        end
        split(left, "=", halves);
        split(halves[0], "|", kinds);
        if (halves.size() > 1) begin
          split(halves[1], ",", resps);
          foreach (resps[r]) begin
            int value;
            value = resp_of(resps[r]);
            if (value < 0) table_fail(flow, cond, {"unknown Resp ", resps[r]});
            else step.resps |= 1 << value;
          end
        end
        foreach (kinds[i]) begin
          int kind;
          kind = kind_of(kinds[i]);
          if (kind < 0) table_fail(flow, cond, {"unknown message ", kinds[i]});
          else if (row.step_of[kind] >= 0) table_fail(flow, cond, {"message twice ", kinds[i]});
          else begin
            step.kinds |= longint'(1) << kind;
            row.step_of[kind] = row.nsteps;
          end
        end
        split(steps[s], "<", halves);
        if (halves.size() > 1) begin
          split(halves[1], ",", preds);
          foreach (preds[p]) begin
            int kind;
            kind = kind_of(preds[p]);
            if (kind < 0 || row.step_of[kind] < 0 || row.step_of[kind] == row.nsteps)
              table_fail(flow, cond, {"unknown earlier step ", preds[p]});
            // An answer follows its own snoop, which is checked as it
            // arrives, and may come before a later snoop of the same step.
            else if (!((step.kinds & ANSWER_KINDS) != 0 &&
                       ((longint'(1) << kind) & SNOOP_KINDS) != 0))
              step.preds |= longint'(1) << row.step_of[kind];
          end
        end
        row.steps[row.nsteps] = step;
        row.nsteps++;
      end
      if (!flow_kinds.exists(flow)) flow_kinds[flow] = 0;
      for (int s = 0; s < row.nsteps; s++) flow_kinds[flow] |= row.steps[s].kinds;
      flow_rows[flow].push_back(rows.size());
      rows.push_back(row);
    endfunction

    // Copy the rows of one flow, except those whose condition names a word
    // of skip, to another flow.
    function void copy_rows(string from, string to, string skip[$]);
      int count;
      count = rows.size();
      for (int r = 0; r < count; r++) begin
        row_t row;
        logic skipped;
        if (rows[r].flow != from) continue;
        skipped = 1'b0;
        foreach (skip[w]) begin
          string cond;
          cond = rows[r].cond;
          for (int i = 0; i + skip[w].len() <= cond.len(); i++)
          if (cond.substr(i, i + skip[w].len() - 1) == skip[w]) skipped = 1'b1;
        end
        if (skipped) continue;
        row      = rows[r];
        row.flow = to;
        if (!flow_kinds.exists(to)) flow_kinds[to] = 0;
        for (int k = 0; k < row.nsteps; k++) flow_kinds[to] |= row.steps[k].kinds;
        flow_rows[to].push_back(rows.size());
        rows.push_back(row);
      end
    endfunction

    localparam longint SNOOP_KINDS = (longint'(1) << M_SNPSH) | (longint'(1) << M_SNPSHF) |
        (longint'(1) << M_SNPONCE) | (longint'(1) << M_SNPONCEF) | (longint'(1) << M_SNPUNQ) |
        (longint'(1) << M_SNPUNQF) | (longint'(1) << M_SNPCS) | (longint'(1) << M_SNPCI) |
        (longint'(1) << M_SNPMI) | (longint'(1) << M_SNPSTASH);
    // Messages the slice sends. Two of them may leave in the same cycle even
    // where one must follow the other, since both are decided by then.
    localparam longint SLICE_KINDS = (longint'(1) << M_RETRY) | (longint'(1) << M_COMP) |
        (longint'(1) << M_CDBID) | (longint'(1) << M_DBID) | (longint'(1) << M_DBIDORD) |
        (longint'(1) << M_RSEP) | (longint'(1) << M_HDATA) | (longint'(1) << M_HCMO) |
        (longint'(1) << M_HPERSIST) | (longint'(1) << M_HCPERSIST) | SNOOP_KINDS |
        (longint'(1) << M_DSREAD) | (longint'(1) << M_DSDMT) | (longint'(1) << M_DSSEP) |
        (longint'(1) << M_DSWR) | (longint'(1) << M_DSDWT) | (longint'(1) << M_DSCSPS) |
        (longint'(1) << M_HDATAS);
    // Messages that show a transaction has had its pass: the slice's own
    // answers to the requester and the downstream requests named after it
    localparam longint PASS_KINDS = (longint'(1) << M_COMP) | (longint'(1) << M_CDBID) |
        (longint'(1) << M_DBID) | (longint'(1) << M_DBIDORD) | (longint'(1) << M_RSEP) |
        (longint'(1) << M_HDATA) | (longint'(1) << M_HCMO) | (longint'(1) << M_HPERSIST) |
        (longint'(1) << M_HCPERSIST) | (longint'(1) << M_DSDMT) | (longint'(1) << M_DSSEP) |
        (longint'(1) << M_DSDWT);
    localparam longint ANSWER_KINDS = (longint'(1) << M_SRESP) | (longint'(1) << M_SRDATA) |
        (longint'(1) << M_SRDPD) | (longint'(1) << M_SFWDED) | (longint'(1) << M_SSTASHR);

    // Parts used by many rows: a memory read through the slice, a write down
    // (after the named steps), DMT and Sep
    localparam string MEM = "DSREAD<REQ; SDATAH<DSREAD; SRR<DSREAD";
    localparam string DMT = "DSDMT<REQ; SDMT=UC<DSDMT; SRR<DSDMT; ACKM<SDMT";
    localparam string SEP = "DSSEP<REQ; RSEP=I<DSSEP; SSEP=I<DSSEP; SRR<DSSEP";

    function string down(string after);
      return {"DSWR", after == "" ? "" : {"<", after}, "; SDBID<DSWR; SCOMP<DSWR; HDATAS<SDBID"};
    endfunction

    function string down_opt(string after);
      return {"DSWR?", after == "" ? "" : {"<", after},
              "; SDBID?<DSWR; SCOMP?<DSWR; HDATAS?<SDBID"};
    endfunction

    function void build_tables();
      // Reads (4.2): shared reads
      add("SharedRead", "no others, SLC",                 "1", "REQ; HDATA=UC<REQ; ACK<HDATA");
      add("SharedRead", "no others, memory",              "1", {"REQ; ", MEM, "; HDATA=UC<SDATAH; ACK<HDATA"});
      add("SharedRead", "no others, DMT",                 "1", {"REQ; ", DMT});
      add("SharedRead", "sharers, SLC",                   "1", "REQ; HDATA=SC<REQ; ACK<HDATA");
      add("SharedRead", "sharers, memory",                "1", {"REQ; ", MEM, "; HDATA=SC<SDATAH; ACK<HDATA"});
      add("SharedRead", "owner, DCT",                     "1", "REQ; SNPSHF<REQ; ODATA=SC<SNPSHF; SFWDED=SC,SD<SNPSHF; ACK<ODATA");
      add("SharedRead", "owner, DCT fallback dirty",      "1", {"REQ; SNPSHF<REQ; SRDPD=I_PD<SNPSHF; DSREAD?<REQ; SDATAH?<DSREAD; SRR?<DSREAD; HDATA=SC<SRDPD; ACK<HDATA; ", down_opt("SRDPD")});
      add("SharedRead", "owner, DCT fallback, SLC",       "1", "REQ; SNPSHF<REQ; SRESP=I<SNPSHF; HDATA=SC<SRESP; ACK<HDATA");
      add("SharedRead", "owner, DCT fallback, memory",    "1", {"REQ; SNPSHF<REQ; SRESP=I<SNPSHF; ", MEM, "; HDATA=SC<SRESP,SDATAH; ACK<HDATA"});
      add("SharedRead", "owner, no DCT, snoop data",      "1", {"REQ; SNPSH<REQ; SRDATA|SRDPD=SC,SC_PD,I,I_PD<SNPSH; HDATA=SC<SRDATA; ACK<HDATA; ", down_opt("SRDATA")});
      add("SharedRead", "owner, no DCT, SLC",             "1", "REQ; SNPSH<REQ; SRESP=SC,I<SNPSH; HDATA=SC<SRESP; ACK<HDATA");
      add("SharedRead", "owner, no DCT, memory",          "1", {"REQ; SNPSH<REQ; SRESP=SC,I<SNPSH; ", MEM, "; HDATA=SC<SRESP,SDATAH; ACK<HDATA"});

      // unique reads
      add("UniqueRead", "no others, SLC",                 "1", "REQ; HDATA=UC<REQ; ACK<HDATA");
      add("UniqueRead", "no others, memory",              "1", {"REQ; ", MEM, "; HDATA=UC<SDATAH; ACK<HDATA"});
      add("UniqueRead", "no others, DMT",                 "1", {"REQ; ", DMT});
      add("UniqueRead", "owner, DCT",                     "1", "REQ; SNPUNQF<REQ; ODATA=UC,UC_PD<SNPUNQF; SFWDED=I<SNPUNQF; ACK<ODATA");
      add("UniqueRead", "owner, DCT fallback dirty",      "1", "REQ; SNPUNQF<REQ; SRDPD=I_PD<SNPUNQF; DSREAD?<REQ; SDATAH?<DSREAD; SRR?<DSREAD; HDATA=UC_PD<SRDPD; ACK<HDATA");
      add("UniqueRead", "owner, DCT fallback, SLC",       "1", "REQ; SNPUNQF<REQ; SRESP=I<SNPUNQF; HDATA=UC<SRESP; ACK<HDATA");
      add("UniqueRead", "owner, DCT fallback, memory",    "1", {"REQ; SNPUNQF<REQ; SRESP=I<SNPUNQF; ", MEM, "; HDATA=UC<SRESP,SDATAH; ACK<HDATA"});
      add("UniqueRead", "owner, DCT fallback, DMT",       "1", "REQ; SNPUNQF<REQ; SRESP=I<SNPUNQF; DSDMT<SRESP; SDMT=UC<DSDMT; SRR<DSDMT; ACKM<SDMT");
      add("UniqueRead", "others, dirty data",             "1", "REQ; SNPUNQ+<REQ; SRESP|SRDATA=I*<SNPUNQ; SRDPD=I_PD+<SNPUNQ; DSREAD?<REQ; SDATAH?<DSREAD; SRR?<DSREAD; HDATA=UC_PD<SRESP,SRDPD,SDATAH; ACK<HDATA");
      add("UniqueRead", "others, clean data",             "1", "REQ; SNPUNQ+<REQ; SRESP=I*<SNPUNQ; SRDATA=I+<SNPUNQ; HDATA=UC<SRESP,SRDATA; ACK<HDATA");
      add("UniqueRead", "others, SLC",                    "1", "REQ; SNPUNQ+<REQ; SRESP=I+<SNPUNQ; HDATA=UC<SRESP; ACK<HDATA");
      add("UniqueRead", "others, memory",                 "1", {"REQ; SNPUNQ+<REQ; SRESP=I+<SNPUNQ; ", MEM, "; HDATA=UC<SRESP,SDATAH; ACK<HDATA"});
      add("UniqueRead", "others, DMT",                    "1", "REQ; SNPUNQ+<REQ; SRESP=I+<SNPUNQ; DSDMT<SRESP; SDMT=UC<DSDMT; SRR<DSDMT; ACKM<SDMT");

      // MakeReadUnique with Excl (4.11): passing through the slice, failing
      // as a shared read
      copy_rows("UniqueRead", "ExclUniqueRead", '{"DCT", "DMT"});
      copy_rows("SharedRead", "ExclUniqueRead", '{});

      // once reads and ReadNoSnp
      add("OnceRead",   "no owner, SLC",                  "-", "REQ; HDATA=I<REQ; ACK~<HDATA");
      add("OnceRead",   "no owner, memory",               "-", {"REQ; ", MEM, "; HDATA=I<SDATAH; ACK~<HDATA"});
      add("OnceRead",   "no owner, DMT",                  "1", {"REQ; ", DMT});
      add("OnceRead",   "no owner, Sep",                  "0", {"REQ; ", SEP});
      add("OnceRead",   "owner, DCT",                     "-", "REQ; SNPONCEF<REQ; ODATA=I<SNPONCEF; SFWDED<SNPONCEF; ACK~<ODATA");
      add("OnceRead",   "owner, DCT fallback dirty",      "-", {"REQ; SNPONCEF<REQ; SRDPD=I_PD<SNPONCEF; DSREAD?<REQ; SDATAH?<DSREAD; SRR?<DSREAD; HDATA=I<SRDPD; ACK~<HDATA; ", down_opt("SRDPD")});
      add("OnceRead",   "owner, DCT fallback, SLC",       "-", "REQ; SNPONCEF<REQ; SRESP=I<SNPONCEF; HDATA=I<SRESP; ACK~<HDATA");
      add("OnceRead",   "owner, DCT fallback, memory",    "-", {"REQ; SNPONCEF<REQ; SRESP=I<SNPONCEF; ", MEM, "; HDATA=I<SRESP,SDATAH; ACK~<HDATA"});
      add("OnceRead",   "owner, no DCT, snoop data",      "-", "REQ; SNPONCE<REQ; SRDATA=UC,SC,SD,I<SNPONCE; HDATA=I<SRDATA; ACK~<HDATA");
      add("OnceRead",   "owner, no DCT, SLC",             "-", "REQ; SNPONCE<REQ; SRESP=I,SC,UC<SNPONCE; HDATA=I<SRESP; ACK~<HDATA");
      add("OnceRead",   "owner, no DCT, memory",          "-", {"REQ; SNPONCE<REQ; SRESP=I,SC,UC<SNPONCE; ", MEM, "; HDATA=I<SRESP,SDATAH; ACK~<HDATA"});
      add("ReadNoSnp",  "SLC",                            "-", "REQ; HDATA=I<REQ; ACK~<HDATA");
      add("ReadNoSnp",  "memory",                         "-", {"REQ; ", MEM, "; HDATA=I<SDATAH; ACK~<HDATA"});
      add("ReadNoSnp",  "DMT",                            "1", {"REQ; ", DMT});
      add("ReadNoSnp",  "Sep",                            "0", {"REQ; ", SEP});

      // Dataless requests (4.3)
      add("CleanUnique", "no others",                     "1", "REQ; COMP=UC<REQ; ACK<COMP");
      add("CleanUnique", "others",                        "1", "REQ; SNPCI+<REQ; SRESP|SRDATA=I+<SNPCI; COMP=UC<SRESP; ACK<COMP");
      add("CleanUnique", "others, dirty data",            "1", {"REQ; SNPCI+<REQ; SRESP|SRDATA=I*<SNPCI; SRDPD=I_PD+<SNPCI; ", down_opt("SRDPD"), "; COMP=UC<SRESP,SRDPD,SDBID,HDATAS; ACK<COMP"});
      add("ExclCleanUnique", "failed",                    "1", "REQ; COMP=I<REQ; ACK<COMP");
      copy_rows("CleanUnique", "ExclCleanUnique", '{});
      add("MakeUnique",  "no others",                     "1", "REQ; COMP=UC<REQ; ACK<COMP");
      add("MakeUnique",  "others",                        "1", "REQ; SNPMI+<REQ; SRESP=I+<SNPMI; COMP=UC<SRESP; ACK<COMP");
      add("Evict",       "evict",                         "-", "REQ; COMP=I<REQ");
      add("StashOnce",   "no stash snoop",                "-", "REQ; COMP=I<REQ");
      add("StashOnce",   "stash snoop",                   "-", "REQ; SNPSTASH<REQ; SSTASHR<SNPSTASH; COMP=I<SSTASHR");

      // Cache maintenance (4.4)
      add("CleanShared",  "no dirty data",                "-", "REQ; SNPCS*<REQ; SRESP|SRDATA*<SNPCS; COMP<SRESP");
      add("CleanShared",  "dirty data",                   "-", {"REQ; SNPCS+<REQ; SRESP|SRDATA*<SNPCS; SRDPD+<SNPCS; ", down_opt("SRDPD"), "; COMP<SRESP,SRDPD,SDBID,HDATAS"});
      add("CleanInvalid", "no dirty data",                "-", "REQ; SNPCI*<REQ; SRESP|SRDATA=I*<SNPCI; COMP<SRESP");
      add("CleanInvalid", "dirty data",                   "-", {"REQ; SNPCI+<REQ; SRESP|SRDATA=I*<SNPCI; SRDPD=I_PD+<SNPCI; ", down_opt("SRDPD"), "; COMP<SRESP,SRDPD,SDBID,HDATAS"});
      add("MakeInvalid",  "invalidate",                   "-", "REQ; SNPMI*<REQ; SRESP=I*<SNPMI; COMP<SRESP");
      add("CleanSharedPersist", "persist",                "-", {"REQ; SNPCS*<REQ; SRESP|SRDATA|SRDPD*<SNPCS; ", down_opt("SRESP"), "; DSCSPS<SRESP,SDBID,HDATAS; SCMO<DSCSPS; SPERSIST<DSCSPS; COMP<SCMO,SPERSIST"});
      add("CleanSharedPersistSep", "Comp then Persist",   "-", {"REQ; SNPCS*<REQ; SRESP|SRDATA|SRDPD*<SNPCS; ", down_opt("SRESP"), "; DSCSPS<SRESP,SDBID,HDATAS; SCMO<DSCSPS; SPERSIST<DSCSPS; COMP<SCMO; HPERSIST<SPERSIST,COMP"});
      add("CleanSharedPersistSep", "CompPersist",         "-", {"REQ; SNPCS*<REQ; SRESP|SRDATA|SRDPD*<SNPCS; ", down_opt("SRESP"), "; DSCSPS<SRESP,SDBID,HDATAS; SCMO<DSCSPS; SPERSIST<DSCSPS; HCPERSIST<SCMO,SPERSIST"});

      // Immediate writes (4.5), WriteNoSnp
      add("WriteNoSnp", "DWT",                            "-", "REQ; DSDWT<REQ; SDBIDR<DSDWT; RDATAS<SDBIDR; SCOMP=I<RDATAS; COMP<SCOMP; ACK~<COMP");
      add("WriteNoSnp", "DWT, cancelled",                 "-", "REQ; DSDWT<REQ; SDBIDR<DSDWT; RCANCELS<SDBIDR; SCOMP=1<RCANCELS; COMP<SCOMP; ACK~<COMP");
      add("WriteNoSnp", "no DWT, SLC",                    "-", "REQ; CDBID<REQ; WDATA<CDBID; ACK~<CDBID");
      add("WriteNoSnp", "no DWT, written down",           "-", {"REQ; CDBID<REQ; WDATA<CDBID; ACK~<CDBID; ", down("WDATA")});
      add("WriteNoSnp", "no DWT, allocated",              "-", {"REQ; CDBID<REQ; WDATA<CDBID; ACK~<CDBID; ", MEM});
      add("WriteNoSnp", "no DWT, cancelled",              "-", "REQ; CDBID<REQ; WCANCEL<CDBID; ACK~<CDBID");
      add("WriteNoSnp", "no DWT, cancelled, allocated",   "-", {"REQ; CDBID<REQ; WCANCEL<CDBID; ACK~<CDBID; ", MEM});
      add("WriteNoSnp", "ordered, SLC",                   "1", "REQ; DBIDORD<REQ; WDATA|WCANCEL<DBIDORD; COMP<DBIDORD; ACK<COMP");
      add("WriteNoSnp", "ordered, written down",          "1", {"REQ; DBIDORD<REQ; WDATA<DBIDORD; COMP<DBIDORD; ACK<COMP; ", down("WDATA")});

      // WriteUnique
      add("WriteUnique", "DWT",                           "-", "REQ; SNPCI*<REQ; SRESP|SRDATA=I*<SNPCI; DSDWT<REQ,SRESP; SDBIDR<DSDWT; RDATAS<SDBIDR; SCOMP=I<RDATAS; COMP<SCOMP; ACK~<COMP");
      add("WriteUnique", "DWT, cancelled",                "-", "REQ; SNPCI*<REQ; SRESP|SRDATA=I*<SNPCI; DSDWT<REQ,SRESP; SDBIDR<DSDWT; RCANCELS<SDBIDR; SCOMP=1<RCANCELS; COMP<SCOMP; ACK~<COMP");
      add("WriteUnique", "no snoops, SLC",                "-", "REQ; CDBID<REQ; WDATA<CDBID; ACK~<CDBID");
      add("WriteUnique", "no snoops, written down",       "-", {"REQ; CDBID<REQ; WDATA<CDBID; ACK~<CDBID; ", down("WDATA")});
      add("WriteUnique", "no snoops, allocated",          "-", {"REQ; CDBID<REQ; WDATA<CDBID; ACK~<CDBID; ", MEM});
      add("WriteUnique", "no snoops, cancelled",          "-", "REQ; CDBID<REQ; WCANCEL<CDBID; ACK~<CDBID");
      add("WriteUnique", "no snoops, cancelled, allocated", "-", {"REQ; CDBID<REQ; WCANCEL<CDBID; ACK~<CDBID; ", MEM});
      add("WriteUnique", "snoops, SLC",                   "-", "REQ; DBID<REQ; SNPCI+<REQ; WDATA|WCANCEL<DBID; SRESP|SRDATA|SRDPD+<SNPCI; COMP<SRESP; ACK~<COMP");
      add("WriteUnique", "snoops, written down",          "-", {"REQ; DBID<REQ; SNPCI+<REQ; WDATA|WCANCEL<DBID; SRESP|SRDATA|SRDPD+<SNPCI; COMP<SRESP; ACK~<COMP; ", down("WDATA,SRESP")});
      add("WriteUnique", "ordered, no snoops, SLC",       "1", "REQ; DBIDORD<REQ; WDATA|WCANCEL<DBIDORD; COMP<DBIDORD; ACK<COMP");
      add("WriteUnique", "ordered, no snoops, written down", "1", {"REQ; DBIDORD<REQ; WDATA|WCANCEL<DBIDORD; COMP<DBIDORD; ACK<COMP; ", down("WDATA")});
      add("WriteUnique", "ordered, snoops, SLC",          "1", "REQ; DBIDORD<REQ; SNPCI+<REQ; WDATA|WCANCEL<DBIDORD; SRESP|SRDATA|SRDPD+<SNPCI; COMP<SRESP; ACK<COMP");
      add("WriteUnique", "ordered, snoops, written down", "1", {"REQ; DBIDORD<REQ; SNPCI+<REQ; WDATA|WCANCEL<DBIDORD; SRESP|SRDATA|SRDPD+<SNPCI; COMP<SRESP; ACK<COMP; ", down("WDATA,SRESP")});

      // Zero writes (4.6)
      add("WriteZero", "no snoops, SLC",                  "-", "REQ; CDBID<REQ; ACK~<CDBID");
      add("WriteZero", "no snoops, written down",         "-", {"REQ; CDBID<REQ; ACK~<CDBID; ", down("")});
      add("WriteZero", "snoops, SLC",                     "-", "REQ; DBID<REQ; SNPCI+<REQ; SRESP|SRDATA|SRDPD+<SNPCI; COMP<SRESP; ACK~<COMP");
      add("WriteZero", "snoops, written down",            "-", {"REQ; DBID<REQ; SNPCI+<REQ; SRESP|SRDATA|SRDPD+<SNPCI; COMP<SRESP; ACK~<COMP; ", down("SRESP")});
      add("WriteZero", "ordered, SLC",                    "1", "REQ; DBIDORD<REQ; SNPCI*<REQ; SRESP|SRDATA|SRDPD*<SNPCI; COMP<DBIDORD,SRESP; ACK<COMP");
      add("WriteZero", "ordered, written down",           "1", {"REQ; DBIDORD<REQ; SNPCI*<REQ; SRESP|SRDATA|SRDPD*<SNPCI; COMP<DBIDORD,SRESP; ACK<COMP; ", down("SRESP")});

      // WriteUniqueFullStash (4.7)
      add("WriteUniqueFullStash", "no snoops",            "-", {"REQ; CDBID<REQ; WDATA<CDBID; ACK~<CDBID; ", down_opt("WDATA"), "; SNPSTASH?<CDBID; SSTASHR?<SNPSTASH"});
      add("WriteUniqueFullStash", "snoops",               "-", {"REQ; DBID<REQ; SNPCI+<REQ; WDATA<DBID; SRESP|SRDATA|SRDPD+<SNPCI; COMP<SRESP; ACK~<COMP; ", down_opt("WDATA,SRESP"), "; SNPSTASH?<COMP; SSTASHR?<SNPSTASH"});
      add("WriteUniqueFullStash", "DWT",                  "-", "REQ; SNPCI*<REQ; SRESP|SRDATA=I*<SNPCI; DSDWT<REQ,SRESP; SDBIDR<DSDWT; RDATAS<SDBIDR; SCOMP=I<RDATAS; COMP<SCOMP; ACK~<COMP; SNPSTASH?<COMP; SSTASHR?<SNPSTASH");

      // Copy-backs (4.8)
      add("CopyBack", "kept or dropped",                  "-", "REQ; CDBID<REQ; CBDATA<CDBID");
      add("CopyBack", "written down",                     "-", {"REQ; CDBID<REQ; CBDATA=UC_PD,SD_PD<CDBID; ", down("CBDATA")});
      add("CopyBack", "allocated, filled from memory",    "-", "REQ; CDBID<REQ; CBDATA=I<CDBID; DSREAD<CBDATA; SDATAH<DSREAD; SRR<DSREAD");
      // WriteBackPtl may bring part of a line, so an allocated way may be
      // filled from memory first, from the pass on (4.1)
      copy_rows("CopyBack", "CopyBackPtl", '{});
      add("CopyBackPtl", "allocated, merged over memory", "-", "REQ; CDBID<REQ; CBDATA<CDBID; DSREAD<REQ; SDATAH<DSREAD; SRR<DSREAD");
      add("WriteEvictOrEvict", "evict",                   "1", "REQ; COMP=I<REQ; ACK<COMP");

      // Combined write and CMO (4.9)
      add("WriteCmo", "no snoops",                        "-", {"REQ; CDBID<REQ; WDATA|WCANCEL|CBDATA<CDBID; ACK~<CDBID; ", down_opt("WDATA"), "; HCMO<CDBID,WDATA,SDBID,HDATAS"});
      add("WriteCmo", "snoops",                           "-", {"REQ; DBID|CDBID<REQ; SNPCI+<REQ; WDATA|WCANCEL|CBDATA<DBID; SRESP|SRDATA|SRDPD+<SNPCI; COMP?<SRESP; ACK~<COMP; ", down_opt("WDATA,SRESP"), "; HCMO<COMP,WDATA,SDBID,HDATAS"});
      add("WriteCmo", "DWT",                              "-", "REQ; SNPCI*<REQ; SRESP|SRDATA=I*<SNPCI; DSDWT<REQ,SRESP; SDBIDR<DSDWT; RDATAS|RCANCELS<SDBIDR; SCOMP<RDATAS; COMP<SCOMP; ACK~<COMP; HCMO<COMP");
      add("WritePersistCmo", "no DWT, CompCMO and Persist", "-", {"REQ; DBID|CDBID<REQ; SNPCI*<REQ; WDATA|WCANCEL|CBDATA<DBID; SRESP|SRDATA|SRDPD*<SNPCI; COMP?<SRESP; ACK~<COMP; ", down("WDATA"), "; DSCSPS<SDBID,HDATAS; SCMO<DSCSPS; SPERSIST<DSCSPS; HCMO<SCMO,DBID; HPERSIST<SPERSIST,HCMO"});
      add("WritePersistCmo", "no DWT, CompPersist",       "-", {"REQ; DBID|CDBID<REQ; SNPCI*<REQ; WDATA|WCANCEL|CBDATA<DBID; SRESP|SRDATA|SRDPD*<SNPCI; COMP?<SRESP; ACK~<COMP; ", down("WDATA"), "; DSCSPS<SDBID,HDATAS; SCMO<DSCSPS; SPERSIST<DSCSPS; HCPERSIST<SCMO,SPERSIST,DBID"});
      add("WritePersistCmo", "DWT, CompCMO and Persist",  "-", "REQ; SNPCI*<REQ; SRESP|SRDATA=I*<SNPCI; DSDWT<REQ,SRESP; SDBIDR<DSDWT; RDATAS|RCANCELS<SDBIDR; SCOMP<RDATAS; COMP<SCOMP; ACK~<COMP; DSCSPS<SCOMP; SCMO<DSCSPS; SPERSIST<DSCSPS; HCMO<SCMO,COMP; HPERSIST<SPERSIST,HCMO");
      add("WritePersistCmo", "DWT, CompPersist",          "-", "REQ; SNPCI*<REQ; SRESP|SRDATA=I*<SNPCI; DSDWT<REQ,SRESP; SDBIDR<DSDWT; RDATAS|RCANCELS<SDBIDR; SCOMP<RDATAS; COMP<SCOMP; ACK~<COMP; DSCSPS<SCOMP; SCMO<DSCSPS; SPERSIST<DSCSPS; HCPERSIST<SCMO,SPERSIST,COMP");
      // A copy-back persist form with nothing dirty to write goes straight on
      // to the persist CMO once its data is handled.
      add("WritePersistCmo", "copy-back, nothing written, CompCMO and Persist", "-", "REQ; CDBID<REQ; CBDATA=I,UC,SC<CDBID; DSCSPS<CBDATA; SCMO<DSCSPS; SPERSIST<DSCSPS; HCMO<SCMO; HPERSIST<SPERSIST,HCMO");
      add("WritePersistCmo", "copy-back, nothing written, CompPersist", "-", "REQ; CDBID<REQ; CBDATA=I,UC,SC<CDBID; DSCSPS<CBDATA; SCMO<DSCSPS; SPERSIST<DSCSPS; HCPERSIST<SCMO,SPERSIST");
      // A copy-back CleanSh or CleanShPerSep form whose requester lost the
      // line snoops the other listed clusters, and writes their dirty data
      // to the SLC or down, before CompCMO or the persist CMO.
      add("WriteCmo", "copy-back, lost line",             "-", "REQ; CDBID<REQ; SNPCS+<REQ; CBDATA=I,UC,SC<CDBID; SRESP|SRDATA*<SNPCS; HCMO<CBDATA,SRESP");
      add("WriteCmo", "copy-back, lost line, dirty data", "-", {"REQ; CDBID<REQ; SNPCS+<REQ; CBDATA=I,UC,SC<CDBID; SRESP|SRDATA*<SNPCS; SRDPD+<SNPCS; ", down_opt("SRDPD"), "; HCMO<CBDATA,SRESP,SRDPD,SDBID,HDATAS"});
      add("WritePersistCmo", "copy-back, lost line, CompCMO and Persist", "-", {"REQ; CDBID<REQ; SNPCS+<REQ; CBDATA=I,UC,SC<CDBID; SRESP|SRDATA|SRDPD*<SNPCS; ", down_opt("SRDPD"), "; DSCSPS<CBDATA,SRESP,SDBID,HDATAS; SCMO<DSCSPS; SPERSIST<DSCSPS; HCMO<SCMO; HPERSIST<SPERSIST,HCMO"});
      add("WritePersistCmo", "copy-back, lost line, CompPersist", "-", {"REQ; CDBID<REQ; SNPCS+<REQ; CBDATA=I,UC,SC<CDBID; SRESP|SRDATA|SRDPD*<SNPCS; ", down_opt("SRDPD"), "; DSCSPS<CBDATA,SRESP,SDBID,HDATAS; SCMO<DSCSPS; SPERSIST<DSCSPS; HCPERSIST<SCMO,SPERSIST"});

      // Atomics (4.10)
      add("AtomicLoad",  "SLC or snoop data",             "0", {"REQ; DBID<REQ; WDATA<DBID; SNPCI*<REQ; SRESP|SRDATA|SRDPD*<SNPCI; HDATA=I<WDATA,SRESP; ", down_opt("WDATA,SRESP")});
      add("AtomicLoad",  "memory",                        "0", {"REQ; DBID<REQ; WDATA<DBID; SNPCI*<REQ; SRESP|SRDATA|SRDPD*<SNPCI; ", MEM, "; HDATA=I<WDATA,SRESP,SDATAH; ", down_opt("WDATA,SRESP,SDATAH")});
      add("AtomicStore", "SLC or snoop data",             "0", {"REQ; DBID<REQ; WDATA<DBID; SNPCI*<REQ; SRESP|SRDATA|SRDPD*<SNPCI; COMP=I<WDATA,SRESP; ", down_opt("WDATA,SRESP")});
      add("AtomicStore", "memory",                        "0", {"REQ; DBID<REQ; WDATA<DBID; SNPCI*<REQ; SRESP|SRDATA|SRDPD*<SNPCI; ", MEM, "; COMP=I<WDATA,SRESP,SDATAH; ", down_opt("WDATA,SRESP,SDATAH")});

      // Flows of the slice itself (4.12 and the SLC write-back pool)
      add("BackInvalidation", "no dirty data",            "-", "SNPCI+; SRESP|SRDATA=I*<SNPCI");
      add("BackInvalidation", "dirty data",               "-", {"SNPCI+; SRESP|SRDATA=I*<SNPCI; SRDPD=I_PD+<SNPCI; ", down_opt("SRDPD")});
      add("SlcWriteBack",     "written down",             "-", down(""));

      // Retry (4.13) and the error responder (3.1)
      add("Retry",          "RetryAck",                   "-", "REQ; RETRY<REQ");
      add("ErrorResponder", "Comp",                       "-", "REQ; COMP=I<REQ");
      add("ErrorResponder", "CompDBIDResp",               "-", "REQ; CDBID<REQ; WDATA|WCANCEL|CBDATA?<CDBID");
    endfunction

    txn_c     by_req    [int];
    txn_c     by_req_all[int][$];
    txn_c     by_tracker[int];
    txn_c     pending   [int][$];
    mem_op_c  by_wb     [int];
    mem_op_c  by_mem    [int];
    mem_op_c  by_sub_dbid[int];
    txn_c     by_line   [line_addr_t][$];
    txn_c     open_txns [$];
    txn_c     error_txn [int];
    string    retry_expect [int];
    presence_t retry_mask [int];
    bit       retry_has_mask [int];
    int       flow_rows [string][$];
    int       next_id = 0;

    // expectations of directed tests, per requester
    string     expect_q      [int][$];
    presence_t expect_mask_q [int][$];
    bit        expect_has_mask_q [int][$];

    // results
    int        errors = 0;
    int        reported = 0;
    int        checked = 0;
    int        counts        [string];
    int        grants_open   [int];
    string     report_only   [$];
    bit         trace_on;
    line_addr_t trace_line;

    // ---------------------------------------------------------------------------
    // Errors
    // ---------------------------------------------------------------------------

    function logic is_report_only(string flow);
      foreach (report_only[i]) if (report_only[i] == flow) return 1'b1;
      return 1'b0;
    endfunction

    function string describe(txn_c t);
      if (t == null) return "no transaction";
      if (t.pending) return $sformatf("tracker %0d on line %h", t.tracker, t.line);
      if (t.internal) return $sformatf("%s on line %h (tracker %0d)", t.flow, t.line, t.tracker);
      return $sformatf("%s %s from %0d TxnID %0h line %h", t.flow, t.req.opcode.name(),
                       t.requester, t.txn_id, t.line);
    endfunction

    // A check with a name of its own can be made report-only alone, for a
    // design fault already filed that would otherwise fail every test.
    function void fail_key(txn_c t, string key, string msg);
      if (is_report_only(key)) begin
        reported++;
        $display("REPORT seq at cycle %0d: %s: %s (%s)", now, describe(t), msg, key);
      end else fail(t, {msg, " (", key, ")"});
    endfunction

    function void fail(txn_c t, string msg);
      if (t != null && is_report_only(t.flow)) begin
        reported++;
        $display("REPORT seq at cycle %0d: %s: %s", now, describe(t), msg);
      end else begin
        errors++;
        $display("ERROR seq at cycle %0d: %s: %s", now, describe(t), msg);
      end
      if (t != null) t.error_seen = 1'b1;
    endfunction

    // ---------------------------------------------------------------------------
    // Request classes and forms (2.2)
    // ---------------------------------------------------------------------------

    function string flow_of(req_opcode_e op);
      case (op)
        REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_SHARED: return "SharedRead";
        REQ_READ_UNIQUE, REQ_READ_PREFER_UNIQUE, REQ_MAKE_READ_UNIQUE: return "UniqueRead";
        REQ_READ_ONCE, REQ_READ_ONCE_CLEAN_INVALID, REQ_READ_ONCE_MAKE_INVALID: return "OnceRead";
        REQ_READ_NO_SNP: return "ReadNoSnp";
        REQ_CLEAN_UNIQUE: return "CleanUnique";
        REQ_MAKE_UNIQUE: return "MakeUnique";
        REQ_EVICT: return "Evict";
        REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED: return "StashOnce";
        REQ_CLEAN_SHARED: return "CleanShared";
        REQ_CLEAN_SHARED_PERSIST: return "CleanSharedPersist";
        REQ_CLEAN_SHARED_PERSIST_SEP: return "CleanSharedPersistSep";
        REQ_CLEAN_INVALID: return "CleanInvalid";
        REQ_MAKE_INVALID: return "MakeInvalid";
        REQ_WRITE_NO_SNP_PTL, REQ_WRITE_NO_SNP_FULL: return "WriteNoSnp";
        REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL: return "WriteUnique";
        REQ_WRITE_NO_SNP_ZERO, REQ_WRITE_UNIQUE_ZERO: return "WriteZero";
        REQ_WRITE_UNIQUE_FULL_STASH: return "WriteUniqueFullStash";
        REQ_WRITE_BACK_PTL: return "CopyBackPtl";
        REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL: return "CopyBack";
        REQ_WRITE_EVICT_OR_EVICT: return "WriteEvictOrEvict";
        REQ_WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP, REQ_WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
        REQ_WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP, REQ_WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP,
        REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP, REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP:
        return "WritePersistCmo";
        REQ_WRITE_NO_SNP_FULL_CLEAN_SH, REQ_WRITE_NO_SNP_FULL_CLEAN_INV,
        REQ_WRITE_NO_SNP_PTL_CLEAN_SH, REQ_WRITE_NO_SNP_PTL_CLEAN_INV,
        REQ_WRITE_UNIQUE_FULL_CLEAN_SH, REQ_WRITE_UNIQUE_PTL_CLEAN_SH,
        REQ_WRITE_BACK_FULL_CLEAN_SH, REQ_WRITE_BACK_FULL_CLEAN_INV, REQ_WRITE_CLEAN_FULL_CLEAN_SH:
        return "WriteCmo";
        default: begin
          if (op inside {[REQ_ATOMIC_STORE_ADD : REQ_ATOMIC_STORE_UMIN]}) return "AtomicStore";
          if (op inside {[REQ_ATOMIC_LOAD_ADD : REQ_ATOMIC_COMPARE]}) return "AtomicLoad";
          return "ErrorResponder";
        end
      endcase
    endfunction

    function logic line_sized(req_opcode_e op);
      return op inside {[REQ_READ_CLEAN : REQ_MAKE_READ_UNIQUE], [REQ_CLEAN_UNIQUE : REQ_MAKE_INVALID],
                        REQ_WRITE_NO_SNP_FULL, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_NO_SNP_ZERO,
                        REQ_WRITE_UNIQUE_ZERO, REQ_WRITE_UNIQUE_FULL_STASH,
                        [REQ_WRITE_BACK_PTL : REQ_WRITE_EVICT_OR_EVICT],
                        REQ_WRITE_NO_SNP_FULL_CLEAN_SH, REQ_WRITE_NO_SNP_FULL_CLEAN_INV,
                        REQ_WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP, REQ_WRITE_UNIQUE_FULL_CLEAN_SH,
                        REQ_WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP,
                        [REQ_WRITE_BACK_FULL_CLEAN_SH : REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP]};
    endfunction

    function logic malformed(req_flit_t r);
      int bytes;
      bytes = 1 << int'(r.size);
      if (!is_cluster(r.src_id)) return 1'b1;
      if (flow_of(r.opcode) == "ErrorResponder") return 1'b1;
      if (r.size > SIZE_64) return 1'b1;
      if (line_sized(r.opcode)) return r.size != SIZE_64 || r.addr[5:0] != 6'd0;
      if (r.opcode == REQ_ATOMIC_COMPARE) begin
        if (bytes < 2 || bytes > 32) return 1'b1;
        return (int'(r.addr[5:0]) % (bytes / 2)) != 0;
      end
      if (is_atomic(r.opcode) && bytes > 8) return 1'b1;
      return (int'(r.addr[5:0]) % bytes) != 0;
    endfunction

    // Bytes the requester may write: Size bytes at Addr, or for AtomicCompare
    // the window of Size bytes at Addr rounded down.
    function line_be_t window_of(req_flit_t r);
      line_be_t be;
      int       bytes;
      int       start;
      bytes = 1 << int'(r.size);
      start = int'(r.addr[5:0]);
      if (r.opcode == REQ_ATOMIC_COMPARE) start = start - (start % bytes);
      be = '0;
      for (int b = 0; b < line_bytes; b++) if (b >= start && b < start + bytes) be[b] = 1'b1;
      return be;
    endfunction

    // ---------------------------------------------------------------------------
    // Row matching
    // ---------------------------------------------------------------------------

    function logic match_row(txn_c t, int r);
      int     count[MAX_STEPS];
      longint first[MAX_STEPS];
      longint last [MAX_STEPS];
      if (rows[r].ack == 0 && t.exp_ack) return 1'b0;
      if (rows[r].ack == 1 && !t.exp_ack) return 1'b0;
      for (int s = 0; s < rows[r].nsteps; s++) begin
        count[s] = 0;
        first[s] = 0;
        last[s]  = 0;
      end
      foreach (t.events[e]) begin
        int s;
        s = rows[r].step_of[t.events[e].kind];
        if (s < 0) return 1'b0;
        if (rows[r].steps[s].resps != 0 && !rows[r].steps[s].resps[t.events[e].resp]) return 1'b0;
        if (count[s] == 0 || t.events[e].cycle < first[s]) first[s] = t.events[e].cycle;
        if (count[s] == 0 || t.events[e].cycle > last[s]) last[s] = t.events[e].cycle;
        count[s]++;
      end
      for (int s = 0; s < rows[r].nsteps; s++) begin
        case (rows[r].steps[s].mult)
          "1": if (count[s] != 1) return 1'b0;
          "?": if (count[s] > 1) return 1'b0;
          "+": if (count[s] < 1) return 1'b0;
          "~": if (count[s] != int'(t.exp_ack)) return 1'b0;
          default: ;
        endcase
      end
      for (int s = 0; s < rows[r].nsteps; s++) begin
        if (count[s] == 0) continue;
        for (int p = 0; p < rows[r].nsteps; p++) begin
          if (!rows[r].steps[s].preds[p] || count[p] == 0) continue;
          if (first[s] < last[p]) return 1'b0;
          if (first[s] == last[p] &&
              ((rows[r].steps[s].kinds | rows[r].steps[p].kinds) & ~SLICE_KINDS) != 0)
            return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function int matching_row(txn_c t);
      if (!flow_rows.exists(t.flow)) return -1;
      foreach (flow_rows[t.flow][i]) if (match_row(t, flow_rows[t.flow][i])) return flow_rows[t.flow][i];
      return -1;
    endfunction

    function logic flow_allows(string flow, msg_e kind);
      if (!flow_kinds.exists(flow)) return 1'b0;
      return flow_kinds[flow][kind];
    endfunction

    function string event_list(txn_c t);
      string text;
      text = "";
      foreach (t.events[e])
        text = {text, $sformatf(" %s(%0d)@%0d", kind_names[t.events[e].kind], t.events[e].resp,
                                t.events[e].cycle)};
      return text;
    endfunction

    // ---------------------------------------------------------------------------
    // Recording
    // ---------------------------------------------------------------------------

    function void record(txn_c t, msg_e kind, int resp, int tracker = -1);
      event_t ev;
      ev.kind    = kind;
      ev.resp    = resp;
      ev.cycle   = now;
      ev.tracker = tracker;
      if (t.closed) begin
        fail(t, {"message ", kind_names[kind], " after the transaction was closed"});
        return;
      end
      if (t.pending) begin
        t.events.push_back(ev);
        t.last_cycle = now;
        return;
      end
      if (!flow_allows(t.flow, kind))
        fail(t, {"message ", kind_names[kind], " is in no sequence of this flow"});
      t.events.push_back(ev);
      t.last_cycle = now;
      if (trace_on && t.line == trace_line)
        $display("TRACE seq at cycle %0d: %s: %s(%0d)", now, describe(t), kind_names[kind], resp);
      t.done       = t.open_snoops == 0 && matching_row(t) >= 0;
    endfunction

    function txn_c new_txn(string flow, line_addr_t line);
      txn_c t;
      t                 = new();
      t.id              = next_id++;
      t.flow            = flow;
      t.line            = line;
      t.tracker         = -1;
      t.snoop_qos       = -1;
      t.last_cycle      = now;
      t.expect_cond     = "";
      t.expect_mask     = 1'b0;
      t.snoopees        = '0;
      t.expect_snoopees = '0;
      by_line[line].push_back(t);
      open_txns.push_back(t);
      return t;
    endfunction

    function void set_tracker(txn_c t, int k);
      if (t.tracker >= 0 && t.tracker != k)
        fail(t, $sformatf("tracker %0d used after tracker %0d", k, t.tracker));
      if (k >= int'(NUM_TRACKERS))
        fail(t, $sformatf("DBID or snoop TxnID %0h is not a tracker index", k));
      t.tracker     = k;
      by_tracker[k] = t;
    endfunction

    function void close_txn(txn_c t);
      int r;
      int expected;
      if (t.closed) return;
      t.closed = 1'b1;
      if (t.internal && t.events.size() == 0) return;
      if (t.pending) begin
        if (t.events.size() != 0)
          fail(t, {"downstream requests that no request of the tracker took:", event_list(t)});
        return;
      end
      if (matching_row(t) < 0) repair(t);
      foreach (t.snoop_open[c])
      if (t.snoop_open[c] > 0) fail(t, $sformatf("snoop to cluster %0d never answered", c));
      foreach (t.ops[i]) if (t.ops[i].owner == t) check_mem_done(t.ops[i]);
      if (t.expect_mask && t.snoopees != t.expect_snoopees)
        fail(t, $sformatf("snooped clusters %h, expected %h", t.snoopees, t.expect_snoopees));
      r = matching_row(t);
      expected = -1;
      if (t.expect_cond != "") begin
        string names[$];
        int    known;
        split(t.expect_cond, "|", names);
        known = 0;
        foreach (names[n])
        foreach (flow_rows[t.flow][i]) begin
          int row;
          row = flow_rows[t.flow][i];
          if (rows[row].cond != names[n]) continue;
          known++;
          if (expected < 0 && match_row(t, row)) expected = row;
        end
        if (known != names.size())
          fail(t, {"expected condition '", t.expect_cond, "' is not in the tables of ", t.flow});
        else if (expected < 0) begin
          if (r >= 0)
            fail(t, {"saw legal condition '", rows[r].cond, "', expected '", t.expect_cond, "':",
                     event_list(t)});
          else fail(t, {"no legal sequence, expected '", t.expect_cond, "':", event_list(t)});
          r = -1;
        end else r = expected;
      end else if (r < 0) fail(t, {"no legal sequence:", event_list(t)});
      if (r >= 0) begin
        string key;
        key = {rows[r].flow, " / ", rows[r].cond};
        if (!counts.exists(key)) counts[key] = 0;
        counts[key]++;
        checked++;
      end
    endfunction

    // Close finished transactions that have been quiet for a while, so long
    // runs keep few open records.
    function void close_idle();
      foreach (open_txns[i]) begin
        txn_c t;
        t = open_txns[i];
        if (t.done && now - t.last_cycle > IDLE_CLOSE) begin
          close_txn(t);
          drop_from_line(t);
        end
      end
      drop_closed();
    endfunction

    function void drop_closed();
      txn_c keep[$];
      foreach (open_txns[i]) if (!open_txns[i].closed) keep.push_back(open_txns[i]);
      open_txns = keep;
    endfunction

    function void drop_from_line(txn_c t);
      if (!by_line.exists(t.line)) return;
      for (int i = 0; i < by_line[t.line].size(); i++)
      if (by_line[t.line][i] == t) begin
        by_line[t.line].delete(i);
        break;
      end
      if (by_line[t.line].size() == 0) by_line.delete(t.line);
      prune_ambiguous(t.line);
    endfunction

    // ---------------------------------------------------------------------------
    // Downstream requests (4.14)
    // ---------------------------------------------------------------------------

    // A downstream entry is free for reuse after the last subordinate
    // response to the slice and any DMT CompAck (4.14). DataSepResp goes to
    // the requester on another link, so it may still be on its way.
    function void check_mem_free(mem_op_c op);
      if (op.kind == M_DSSEP) begin
        if (!op.got_receipt)
          fail(op.owner, $sformatf("downstream TxnID %0h reused before its ReadReceipt", op.m));
      end else check_mem_done(op);
    endfunction

    function void check_mem_done(mem_op_c op);
      string what;
      what = "";
      case (op.kind)
        M_DSREAD: if (!op.got_data || !op.got_receipt) what = "read without data or ReadReceipt";
        M_DSDMT:
        if (!op.got_data || !op.got_receipt || !op.got_ack)
          what = "DMT read without data, ReadReceipt or CompAck";
        M_DSSEP: if (!op.got_data || !op.got_receipt) what = "ReadNoSnpSep without data or ReadReceipt";
        M_DSWR: if (!op.got_dbid || !op.got_comp || !op.sent_data) what = "write not finished";
        M_DSDWT: if (!op.got_dbid || !op.got_comp || !op.sent_data) what = "DWT write not finished";
        M_DSCSPS: if (!op.got_cmo || !op.got_persist) what = "CleanSharedPersistSep not finished";
        default: ;
      endcase
      if (what != "") fail(op.owner, $sformatf("downstream TxnID %0h: %s", op.m, what));
    endfunction

    // A slice-bound downstream request names its tracker in ReturnTxnID. It
    // belongs to the transaction that holds the tracker, when that one is on
    // the line, has the request's QoS and still has room for it. A request
    // whose tracker is not yet known gets a placeholder, which its first
    // response or snoop naming the tracker claims. A transaction that has let
    // its line go takes no write down or persist CMO.
    function logic holds_for(txn_c t, line_addr_t line, msg_e kind, qos_t qos);
      if (t == null || t.closed || t.pending || t.line != line) return 1'b0;
      if (!flow_allows(t.flow, kind)) return 1'b0;
      if (t.internal ? qos != 4'hF : t.req.qos != qos) return 1'b0;
      if (kind inside {M_DSWR, M_DSCSPS} && has_released(t)) return 1'b0;
      return can_take(t, kind);
    endfunction

    function txn_c placeholder(int k, line_addr_t line, qos_t qos);
      txn_c t;
      t = null;
      if (pending.exists(k))
        foreach (pending[k][i])
        if (!pending[k][i].closed && pending[k][i].line == line && pending[k][i].req.qos == qos)
          t = pending[k][i];
      if (t != null) return t;
      t         = new_txn("Tracker", line);
      t.pending = 1'b1;
      t.tracker = k;
      t.req.qos = qos;
      pending[k].push_back(t);
      return t;
    endfunction

    // Cycle of the pass of a transaction as its first message shows it, or
    // -1 before that. An SLC write-back is made by a pass on another line,
    // and the error responder and retries make none.
    function longint pass_cycle(txn_c t);
      longint first;
      if (t.flow inside {"SlcWriteBack", "Unknown", "ErrorResponder", "Retry", "Tracker"}) return -1;
      first = -1;
      foreach (t.events[e])
      if ((t.internal || ((longint'(1) << t.events[e].kind) & PASS_KINDS) != 0) &&
          (first < 0 || t.events[e].cycle < first))
        first = t.events[e].cycle;
      return first;
    endfunction

    // A transaction lets its line go before the next pass on the line
    // (6.1), and its tracker before the tracker is given out again. Its own
    // write down and persist CMO are sent before that, and an SLC victim
    // write-back of the line only after it.
    function logic has_released(txn_c t);
      longint mine;
      if (t.released) return 1'b1;
      mine = pass_cycle(t);
      if (mine < 0 || !by_line.exists(t.line)) return 1'b0;
      foreach (by_line[t.line][i])
      if (by_line[t.line][i] != t && pass_cycle(by_line[t.line][i]) > mine) begin
        t.released = 1'b1;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // A tracker named by a response DBID or by a snoop belongs to that
    // transaction from now on. The oldest placeholder of the tracker on the
    // line joins it, and a downstream request that the previous holder took
    // after it was complete may move to it later (repair). Snoops of the
    // previous holder must all be answered by then.
    function void take_tracker(txn_c t, int k);
      txn_c    previous;
      if (t.tracker_known && t.tracker == k) return;
      previous = by_tracker.exists(k) ? by_tracker[k] : null;
      if (previous != null && previous != t && !previous.closed && !previous.pending) begin
        if (previous.open_snoops > 0)
          fail(t, $sformatf("tracker %0d named while %s still waits for snoop answers", k,
                            describe(previous)));
        previous.released = 1'b1;
      end
      if (!t.tracker_known) claim_placeholder(t, k);
      if (next_holder.exists(k)) begin
        foreach (next_holder[k][i]) begin
          mem_op_c op;
          op = next_holder[k][i];
          if (op.owner == t || op.owner.closed || op.owner.line != t.line) continue;
          op.alt = t;
          ambiguous[t.line].push_back(op);
        end
        next_holder.delete(k);
      end
      set_tracker(t, k);
      t.tracker_known = 1'b1;
    endfunction

    function void claim_placeholder(txn_c t, int k);
      txn_c    p;
      mem_op_c ops[$];
      if (!pending.exists(k)) return;
      p = null;
      foreach (pending[k][i])
      if (p == null && !pending[k][i].closed && pending[k][i].line == t.line) p = pending[k][i];
      if (p == null) return;
      if (p.req.qos != t.req.qos)
        fail(t, $sformatf("downstream request of tracker %0d with QoS %h", k, p.req.qos));
      ops = p.ops;
      foreach (ops[i]) begin
        ops[i].alt = t;
        move_op(ops[i]);
        ops[i].alt = null;
      end
      p.closed = 1'b1;
      drop_from_line(p);
      for (int i = 0; i < pending[k].size(); i++)
      if (pending[k][i] == p) begin
        pending[k].delete(i);
        break;
      end
      if (pending[k].size() == 0) pending.delete(k);
    endfunction

    // The newest open request of a requester and TxnID that is on the line
    // and whose flow has the message. A requester may reuse a TxnID while the
    // slice still sends a stash snoop for the old request.
    function txn_c request_of(node_id_t nid, txn_id_t txn_id, line_addr_t line, msg_e kind);
      int key;
      key = (int'(nid) << 8) | int'(txn_id);
      if (!by_req_all.exists(key)) return null;
      for (int i = by_req_all[key].size() - 1; i >= 0; i--) begin
        txn_c t;
        t = by_req_all[key][i];
        if (!t.closed && t.line == line && flow_allows(t.flow, kind)) return t;
      end
      return null;
    endfunction

    // Whether the events of a transaction can still grow into a row
    function logic viable(txn_c t);
      foreach (flow_rows[t.flow][i]) if (prefix_of_row(t, flow_rows[t.flow][i], M_COUNT)) return 1'b1;
      return 1'b0;
    endfunction

    // Whether the events of a transaction, with one more message of the
    // given kind now, can still grow into a row of its flow: no step past
    // its count, and no step ahead of a step it must follow. M_COUNT adds
    // no message.
    function logic can_take(txn_c t, msg_e kind);
      foreach (flow_rows[t.flow][i]) if (prefix_of_row(t, flow_rows[t.flow][i], kind)) return 1'b1;
      return 1'b0;
    endfunction

    function logic prefix_of_row(txn_c t, int r, msg_e kind);
      int     count[MAX_STEPS];
      longint first[MAX_STEPS];
      longint last [MAX_STEPS];
      int     s;
      if (rows[r].ack == 0 && t.exp_ack) return 1'b0;
      if (rows[r].ack == 1 && !t.exp_ack) return 1'b0;
      for (int k = 0; k < rows[r].nsteps; k++) begin
        count[k] = 0;
        first[k] = 0;
        last[k]  = 0;
      end
      foreach (t.events[e]) begin
        s = rows[r].step_of[t.events[e].kind];
        if (s < 0) return 1'b0;
        if (rows[r].steps[s].resps != 0 && !rows[r].steps[s].resps[t.events[e].resp]) return 1'b0;
        if (count[s] == 0 || t.events[e].cycle < first[s]) first[s] = t.events[e].cycle;
        if (count[s] == 0 || t.events[e].cycle > last[s]) last[s] = t.events[e].cycle;
        count[s]++;
      end
      if (kind != M_COUNT) begin
        s = rows[r].step_of[kind];
        if (s < 0) return 1'b0;
        if (count[s] == 0) first[s] = now;
        last[s] = now;
        count[s]++;
      end

      // answers still owed to a downstream request
      if (answers.exists(kind))
      foreach (answers[kind][a]) begin
        int     step;
        longint due;
        step = rows[r].step_of[answers[kind][a]];
        due  = now + longint'(a) + 1;
        if (step < 0) return 1'b0;
        if (count[step] == 0 || due < first[step]) first[step] = due;
        if (count[step] == 0 || due > last[step]) last[step] = due;
        count[step]++;
      end

      for (int k = 0; k < rows[r].nsteps; k++) begin
        case (rows[r].steps[k].mult)
          "1", "?": if (count[k] > 1) return 1'b0;
          "~": if (count[k] > int'(t.exp_ack)) return 1'b0;
          default: ;
        endcase
      end
      for (int k = 0; k < rows[r].nsteps; k++) begin
        if (count[k] == 0) continue;
        for (int p = 0; p < rows[r].nsteps; p++) begin
          if (!rows[r].steps[k].preds[p]) continue;
          if (count[p] == 0) begin
            if (rows[r].steps[p].mult inside {"1", "+"} ||
                (rows[r].steps[p].mult == "~" && t.exp_ack))
              return 1'b0;
            continue;
          end
          if (first[k] < last[p]) return 1'b0;
          if (first[k] == last[p] &&
              ((rows[r].steps[k].kinds | rows[r].steps[p].kinds) & ~SLICE_KINDS) != 0)
            return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // Open transactions of a line with their messages, for error reports
    function string line_list(line_addr_t line, txn_c skip);
      string text;
      text = "";
      if (by_line.exists(line))
        foreach (by_line[line][i])
        if (by_line[line][i] != skip && !by_line[line][i].closed)
          text = {text, "\n    ", describe(by_line[line][i]), ":", event_list(by_line[line][i])};
      return text;
    endfunction

    // -------------------------------------------------------------------------
    // Ambiguous downstream requests
    // -------------------------------------------------------------------------

    // A downstream request taken by a complete holder of its tracker may
    // belong to the next holder instead, since both rows can allow it. It is
    // filed under the holder and moves when the next holder, or the holder,
    // matches no row at its close and the move makes it match.
    mem_op_c ambiguous  [line_addr_t][$];
    mem_op_c next_holder[int][$];

    function void record_op(mem_op_c op, msg_e kind, int resp);
      event_t ev;
      if (!op.owner.closed) begin
        ev.kind    = kind;
        ev.resp    = resp;
        ev.cycle   = now;
        ev.tracker = -1;
        op.events.push_back(ev);
      end
      record(op.owner, kind, resp);
    endfunction

    // Move a downstream request and its messages to its other candidate.
    function void move_op(mem_op_c op);
      txn_c from;
      txn_c to;
      from = op.owner;
      to   = op.alt;
      foreach (op.events[e]) begin
        for (int i = 0; i < from.events.size(); i++)
        if (from.events[i].kind == op.events[e].kind && from.events[i].cycle == op.events[e].cycle &&
            from.events[i].resp == op.events[e].resp) begin
          from.events.delete(i);
          break;
        end
        to.events.push_back(op.events[e]);
        if (op.events[e].cycle > to.last_cycle) to.last_cycle = op.events[e].cycle;
      end
      for (int i = 0; i < from.ops.size(); i++)
      if (from.ops[i] == op) begin
        from.ops.delete(i);
        break;
      end
      for (int i = 0; i < from.mem_ids.size(); i++)
      if (from.mem_ids[i] == op.m) begin
        from.mem_ids.delete(i);
        break;
      end
      to.ops.push_back(op);
      to.mem_ids.push_back(op.m);
      op.owner = to;
      op.alt   = from;
      from.done = from.open_snoops == 0 && matching_row(from) >= 0;
      to.done   = to.open_snoops == 0 && matching_row(to) >= 0;
      if (trace_on && from.line == trace_line)
        $display("TRACE seq at cycle %0d: downstream TxnID %0h moved from %s to %s", now, op.m,
                 describe(from), describe(to));
    endfunction

    // Try each ambiguous read of the line that t owns or could own. A move
    // stays only when t then matches a row and a closed other side still
    // does.
    function void repair(txn_c t);
      if (!ambiguous.exists(t.line)) return;
      foreach (ambiguous[t.line][i]) begin
        mem_op_c op;
        txn_c    other;
        op = ambiguous[t.line][i];
        if (op.alt == null || !(op.owner == t || op.alt == t)) continue;
        if (matching_row(t) >= 0) break;
        other = op.owner == t ? op.alt : op.owner;
        move_op(op);
        if (matching_row(t) < 0 || (other.closed && matching_row(other) < 0)) move_op(op);
      end
    endfunction

    function void prune_ambiguous(line_addr_t line);
      mem_op_c keep[$];
      if (!ambiguous.exists(line)) return;
      foreach (ambiguous[line][i])
      if (!ambiguous[line][i].owner.closed || !ambiguous[line][i].alt.closed)
        keep.push_back(ambiguous[line][i]);
      if (keep.size() == 0) ambiguous.delete(line);
      else ambiguous[line] = keep;
    endfunction

    function void on_tx_req(req_flit_t r);
      mem_op_c    op;
      txn_c       t;
      line_addr_t line;
      msg_e       kind;
      line = r.addr[PA_W-1:LINE_OFFSET_W];
      case (r.opcode)
        REQ_READ_NO_SNP: kind = (r.return_nid == HOME) ? M_DSREAD : M_DSDMT;
        REQ_READ_NO_SNP_SEP: kind = M_DSSEP;
        REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL: kind = r.do_dwt ? M_DSDWT : M_DSWR;
        REQ_CLEAN_SHARED_PERSIST_SEP: kind = M_DSCSPS;
        default: begin
          fail(null, $sformatf("downstream opcode %0h is never sent", r.opcode));
          return;
        end
      endcase

      if (trace_on && line == trace_line)
        $display("TRACE port at cycle %0d: tx_req %s TxnID %h ReturnNID %0d ReturnTxnID %h QoS %h",
                 now, r.opcode.name(), r.txn_id, r.return_nid, r.return_txn_id, r.qos);

      // owner: the requester for DMT, Sep and DWT, else the tracker or
      // write-back entry in ReturnTxnID
      t = null;
      if (kind inside {M_DSDMT, M_DSSEP, M_DSDWT}) begin
        t = request_of(r.return_nid, r.return_txn_id, line, kind);
        if (t == null) begin
          fail(null, $sformatf("%s for node %0d TxnID %0h line %h, which has no open request",
                               kind_names[kind], r.return_nid, r.return_txn_id, line));
          return;
        end
      end else if (r.return_txn_id >= WB_TXN_BASE &&
                   int'(r.return_txn_id) < int'(WB_TXN_BASE) + int'(WB_ENTRIES)) begin
        int e;
        e          = int'(r.return_txn_id - WB_TXN_BASE);
        t          = new_txn("SlcWriteBack", line);
        t.internal = 1'b1;
        if (kind != M_DSWR)
          fail(t, $sformatf("%s with the ReturnTxnID of write-back entry %0d", kind_names[kind], e));
        if (by_wb.exists(e) && !by_wb[e].sent_data)
          fail(t, $sformatf("write-back entry %0d sent again before its write finished", e));
      end else if (int'(r.return_txn_id) < int'(NUM_TRACKERS)) begin
        int k;
        k = int'(r.return_txn_id);
        if (by_tracker.exists(k) && holds_for(by_tracker[k], line, kind, r.qos)) t = by_tracker[k];
        else t = placeholder(k, line, r.qos);
      end else begin
        t          = new_txn("Unknown", line);
        t.internal = 1'b1;
        fail(t, $sformatf("%s with ReturnTxnID %0h, which names no tracker or write-back entry",
                          kind_names[kind], r.return_txn_id));
      end

      // fields
      if (r.src_id != HOME) fail(t, "downstream request with a foreign SrcID");
      if (!is_subordinate(r.tgt_id)) fail(t, $sformatf("downstream request to node %0d", r.tgt_id));
      if (r.txn_id < MEM_TXN_BASE || int'(r.txn_id) >= int'(MEM_TXN_BASE) + int'(MEM_OUTSTANDING))
        fail(t, $sformatf("downstream TxnID %0h outside the table", r.txn_id));
      if (kind inside {M_DSREAD, M_DSWR, M_DSCSPS} && r.return_nid != HOME)
        fail(t, $sformatf("%s with ReturnNID %0d", kind_names[kind], r.return_nid));
      if (kind == M_DSDMT && !r.exp_comp_ack)
        fail_key(t, "DmtExpCompAck", "DMT ReadNoSnp without ExpCompAck");
      if (!t.internal && !t.pending && r.qos != t.req.qos)
        fail(t, "downstream QoS differs from the request");
      if (t.internal && r.qos != 4'hF)
        fail_key(t, "SliceFlowQos", $sformatf("slice flow request with QoS %h, not 0xF", r.qos));
      if (by_mem.exists(int'(r.txn_id))) begin
        mem_op_c old;
        old = by_mem[int'(r.txn_id)];
        if (!old.owner.closed) check_mem_free(old);
      end

      op          = new();
      op.owner    = t;
      op.kind     = kind;
      op.sub      = r.tgt_id;
      op.m        = int'(r.txn_id);
      op.full     = r.opcode == REQ_WRITE_NO_SNP_FULL;
      op.dbid     = -1;
      op.next_of  = -1;
      by_mem[op.m] = op;
      t.mem_ids.push_back(op.m);
      t.ops.push_back(op);
      if (t.flow == "SlcWriteBack") by_wb[int'(r.return_txn_id - WB_TXN_BASE)] = op;
      if (!t.internal && !t.pending && t.done) begin
        op.next_of = int'(r.return_txn_id);
        next_holder[op.next_of].push_back(op);
      end
      record_op(op, kind, 0);
    endfunction

    // ---------------------------------------------------------------------------
    // Snoops (2.4)
    // ---------------------------------------------------------------------------

    function msg_e snoop_kind(snp_opcode_e op);
      case (op)
        SNP_SHARED, SNP_CLEAN, SNP_NOT_SHARED_DIRTY: return M_SNPSH;
        SNP_SHARED_FWD, SNP_CLEAN_FWD, SNP_NOT_SHARED_DIRTY_FWD: return M_SNPSHF;
        SNP_ONCE: return M_SNPONCE;
        SNP_ONCE_FWD: return M_SNPONCEF;
        SNP_UNIQUE: return M_SNPUNQ;
        SNP_UNIQUE_FWD: return M_SNPUNQF;
        SNP_CLEAN_SHARED: return M_SNPCS;
        SNP_CLEAN_INVALID: return M_SNPCI;
        SNP_MAKE_INVALID: return M_SNPMI;
        SNP_STASH_UNIQUE, SNP_STASH_SHARED: return M_SNPSTASH;
        default: return M_COUNT;
      endcase
    endfunction

    function logic forwarding(snp_opcode_e op);
      return op inside {SNP_SHARED_FWD, SNP_CLEAN_FWD, SNP_NOT_SHARED_DIRTY_FWD, SNP_ONCE_FWD,
                        SNP_UNIQUE_FWD};
    endfunction

    function logic pd(resp_state_e resp);
      return resp inside {RESP_I_PD, RESP_SC_PD, RESP_UC_PD, RESP_SD_PD};
    endfunction

    // Allowed answers of table 2.4: opcode class 0 SnpResp, 1 SnpRespData,
    // 2 SnpRespDataPtl, 3 SnpRespFwded.
    function logic answer_allowed(snp_opcode_e op, int form, resp_state_e resp,
                                            resp_state_e fwd_state);
      case (op)
        SNP_SHARED, SNP_CLEAN, SNP_NOT_SHARED_DIRTY:
        return (form == 0 && resp inside {RESP_SC, RESP_I}) ||
            (form == 1 && resp inside {RESP_SC, RESP_SC_PD, RESP_I, RESP_I_PD});
        SNP_ONCE:
        return (form == 0 && resp inside {RESP_I, RESP_SC, RESP_UC}) ||
            (form == 1 && resp inside {RESP_UC, RESP_SC, RESP_SD, RESP_I});
        SNP_UNIQUE, SNP_CLEAN_INVALID:
        return (form == 0 && resp == RESP_I) || (form == 1 && resp inside {RESP_I, RESP_I_PD}) ||
            (form == 2 && resp == RESP_I_PD);
        SNP_CLEAN_SHARED:
        return (form == 0 && resp inside {RESP_UC, RESP_SC, RESP_I}) ||
            (form == 1 && resp inside {RESP_UC_PD, RESP_SC_PD, RESP_I_PD}) ||
            (form == 2 && resp == RESP_I_PD);
        SNP_MAKE_INVALID: return form == 0 && resp == RESP_I;
        SNP_SHARED_FWD, SNP_CLEAN_FWD, SNP_NOT_SHARED_DIRTY_FWD:
        return (form == 3 && resp inside {RESP_SC, RESP_SD} && fwd_state == RESP_SC) ||
            (form == 0 && resp == RESP_I) || (form == 1 && resp == RESP_I_PD);
        SNP_ONCE_FWD:
        return (form == 3 && fwd_state == RESP_I && !pd(resp)) || (form == 0 && resp == RESP_I) ||
            (form == 1 && resp == RESP_I_PD);
        SNP_UNIQUE_FWD:
        return (form == 3 && resp == RESP_I) || (form == 0 && resp == RESP_I) ||
            (form == 1 && resp == RESP_I_PD);
        SNP_STASH_UNIQUE, SNP_STASH_SHARED: return form == 0;
        default: return 1'b0;
      endcase
    endfunction

    // A WriteUniqueFullStash sends its stash snoop after its last response,
    // and only to a valid StashNID other than R (4.7).
    function logic stash_owed(txn_c t);
      if (t.flow != "WriteUniqueFullStash" || !t.req.stash_nid_valid) return 1'b0;
      if (!is_cluster(t.req.stash_nid) || t.req.stash_nid == t.requester) return 1'b0;
      foreach (t.events[e]) if (t.events[e].kind == M_SNPSTASH) return 1'b0;
      return 1'b1;
    endfunction

    function void on_snoop(snp_flit_t s);
      txn_c t;
      msg_e kind;
      int   k;
      k    = int'(s.txn_id);
      kind = snoop_kind(s.opcode);
      if (kind == M_COUNT) begin
        fail(null, $sformatf("snoop opcode %0h is never sent", s.opcode));
        return;
      end

      if (trace_on && s.addr == trace_line)
        $display("TRACE port at cycle %0d: tx_snp %s to %0d TxnID %h FwdNID %0d FwdTxnID %h QoS %h",
                 now, s.opcode.name(), s.tgt_id, s.txn_id, s.fwd_nid, s.fwd_txn_id, s.qos);

      // owner: FwdNID and FwdTxnID name the request, or the slice for a flow
      // of its own, whose fan-out continues on the tracker until it is done.
      // A flow of the slice that has let its line go is done, so a later
      // snoop of the tracker on that line starts a new flow (6.1).
      t = null;
      if (s.fwd_nid == HOME) begin
        if (by_tracker.exists(k) && by_tracker[k].internal && !by_tracker[k].closed &&
            by_tracker[k].line == s.addr && by_tracker[k].ops.size() == 0 &&
            !has_released(by_tracker[k]))
          t = by_tracker[k];
        else begin
          t = new_txn("BackInvalidation", s.addr);
          t.internal = 1'b1;
        end
        if (s.qos != 4'hF)
          fail_key(t, "SliceFlowQos", $sformatf("slice flow snoop with QoS %h, not 0xF", s.qos));
        if (forwarding(s.opcode)) fail(t, "forwarding snoop of a flow of the slice");
        if (s.fwd_txn_id != '0) fail(t, $sformatf("slice flow snoop with FwdTxnID %0h", s.fwd_txn_id));
        if (by_tracker.exists(k) && by_tracker[k] != t && !by_tracker[k].closed &&
            by_tracker[k].open_snoops > 0)
          fail(t, $sformatf("tracker %0d snoops while %s still waits for snoop answers", k,
                            describe(by_tracker[k])));
      end else begin
        t = request_of(s.fwd_nid, s.fwd_txn_id, s.addr, kind);
        if (t == null || t.internal) begin
          fail(null, $sformatf("%s on tracker %0d names node %0d TxnID %0h, which has no open request on line %h",
                               s.opcode.name(), k, s.fwd_nid, s.fwd_txn_id, s.addr));
          return;
        end
        take_tracker(t, k);
      end
      set_tracker(t, k);

      // fields
      if (s.src_id != HOME) fail(t, "snoop with a foreign SrcID");
      if (!is_cluster(s.tgt_id)) fail(t, $sformatf("snoop to node %0d", s.tgt_id));
      if (s.ret_to_src) fail(t, "snoop with RetToSrc set");
      if (!forwarding(s.opcode) && !s.do_not_goto_sd) fail(t, "non-forwarding snoop without DoNotGoToSD");
      if (!t.internal) begin
        if (s.qos != t.req.qos) fail(t, "snoop QoS differs from the request");
        if (s.tgt_id == t.requester && !is_atomic(t.req.opcode)) fail(t, "snoop to the requester");
        if (forwarding(s.opcode) && (s.fwd_nid != t.requester || s.fwd_txn_id != t.txn_id))
          fail(t, $sformatf("forwarding snoop names %0d/%0h", s.fwd_nid, s.fwd_txn_id));
        if (kind == M_SNPSTASH && (!t.req.stash_nid_valid || s.tgt_id != t.req.stash_nid))
          fail(t, $sformatf("stash snoop to %0d, StashNID %0d valid %0b", s.tgt_id,
                            t.req.stash_nid, t.req.stash_nid_valid));
      end
      if (t.snoop_open.exists(int'(s.tgt_id)) && t.snoop_open[int'(s.tgt_id)] > 0)
        fail(t, $sformatf("second snoop to cluster %0d before its answer", s.tgt_id));
      t.snoop_open[int'(s.tgt_id)] = 1;
      t.open_snoops++;
      t.snoop_op[int'(s.tgt_id)]   = int'(s.opcode);
      t.snoopees[s.tgt_id]         = 1'b1;
      t.snooped                    = 1'b1;
      t.snoop_qos                  = int'(s.qos);
      record(t, kind, 0, k);
    endfunction

    // Clusters seen to hold a line dirty. A clean unique copy may turn UD
    // without a message, so a cluster missing here may still be dirty.
    bit dirty_holder[line_addr_t][int];

    function void note_dirty(line_addr_t line, int c, logic dirty);
      if (dirty) dirty_holder[line][c] = 1'b1;
      else if (dirty_holder.exists(line)) begin
        dirty_holder[line].delete(c);
        if (dirty_holder[line].size() == 0) dirty_holder.delete(line);
      end
    endfunction

    function logic held_dirty(line_addr_t line, int c);
      return dirty_holder.exists(line) && dirty_holder[line].exists(c);
    endfunction

    // A snoopee keeps SD as SD and UD behind Resp UC, and every other answer
    // leaves it clean or invalid.
    function void note_answer(line_addr_t line, int c, resp_state_e resp);
      if (resp == RESP_SD) note_dirty(line, c, 1'b1);
      else if (resp != RESP_UC) note_dirty(line, c, 1'b0);
    endfunction

    // A MakeReadUnique requester that still holds its copy dirty ends in UD
    // whatever the grant, so its mark is kept on a clean unique grant.
    function void note_grant(txn_c t, resp_state_e resp);
      if (resp == RESP_UC_PD) note_dirty(t.line, int'(t.requester), 1'b1);
      else if (!(resp == RESP_UC && t.req.opcode == REQ_MAKE_READ_UNIQUE))
        note_dirty(t.line, int'(t.requester), 1'b0);
    endfunction

    function void on_snoop_answer(node_id_t c, int k, int form, resp_state_e resp,
                                            resp_state_e fwd_state);
      txn_c        t;
      snp_opcode_e op;
      msg_e        kind;
      if (!by_tracker.exists(k) || by_tracker[k].closed) begin
        fail(null, $sformatf("snoop answer from %0d for tracker %0d, which has no open transaction",
                             c, k));
        return;
      end
      t = by_tracker[k];
      if (!t.snoop_open.exists(int'(c)) || t.snoop_open[int'(c)] == 0) begin
        fail(t, $sformatf("snoop answer from %0d, which has no open snoop", c));
        return;
      end
      t.snoop_open[int'(c)] = 0;
      t.open_snoops--;
      op = snp_opcode_e'(t.snoop_op[int'(c)]);
      if (!answer_allowed(op, form, resp, fwd_state))
        fail(t, $sformatf("answer form %0d Resp %0d FwdState %0d to %s", form, resp, fwd_state,
                          op.name()));
      if (op inside {SNP_ONCE, SNP_CLEAN_SHARED} && form == 0 && held_dirty(t.line, int'(c)))
        fail(t, $sformatf("SnpResp Resp %0d to %s from cluster %0d, which holds the line dirty",
                          resp, op.name(), c));
      note_answer(t.line, int'(c), resp);
      if (op inside {SNP_STASH_UNIQUE, SNP_STASH_SHARED}) kind = M_SSTASHR;
      else if (form == 3) kind = M_SFWDED;
      else if (form == 0) kind = M_SRESP;
      else if (pd(resp) || form == 2) kind = M_SRDPD;
      else kind = M_SRDATA;
      record(t, kind, int'(resp), k);
    endfunction

    // ---------------------------------------------------------------------------
    // Requests and the requester side
    // ---------------------------------------------------------------------------

    function void on_request(req_flit_t r);
      txn_c t;
      int   key;
      key = (int'(r.src_id) << 8) | int'(r.txn_id);
      // A requester reuses a TxnID once it has every response, while the
      // slice may still write the line down, so the old record stays open
      // for messages found by tracker, line or downstream TxnID.
      t = new_txn(malformed(r) ? "ErrorResponder" : exclusive_flow(r), r.addr[PA_W-1:LINE_OFFSET_W]);
      t.requester = r.src_id;
      t.txn_id    = r.txn_id;
      t.req       = r;
      t.exp_ack   = r.exp_comp_ack;
      by_req[key] = t;
      if (by_req_all.exists(key)) begin
        txn_c keep[$];
        foreach (by_req_all[key][i]) if (!by_req_all[key][i].closed) keep.push_back(by_req_all[key][i]);
        by_req_all[key] = keep;
      end
      by_req_all[key].push_back(t);
      if (expect_q.exists(int'(r.src_id)) && expect_q[int'(r.src_id)].size() > 0 && r.allow_retry)
      begin
        t.expect_cond     = expect_q[int'(r.src_id)].pop_front();
        t.expect_snoopees = expect_mask_q[int'(r.src_id)].pop_front();
        t.expect_mask     = expect_has_mask_q[int'(r.src_id)].pop_front();
      end else if (!r.allow_retry && retry_expect.exists(key)) begin
        t.expect_cond     = retry_expect[key];
        t.expect_snoopees = retry_mask[key];
        t.expect_mask     = retry_has_mask[key];
        retry_expect.delete(key);
      end
      if (trace_on && t.line == trace_line)
        $display("TRACE port at cycle %0d: rx_req %s from %0d TxnID %h QoS %h AllowRetry %0b", now,
                 r.opcode.name(), r.src_id, r.txn_id, r.qos, r.allow_retry);
      if (!r.allow_retry && r.pcrd_type != 1'b0) fail(t, "re-send with PCrdType set");
      record(t, M_REQ, 0);
    endfunction

    // A snoopable exclusive store passes or fails at its pass (4.11), and a
    // failing one runs a flow of its own.
    function string exclusive_flow(req_flit_t r);
      if (r.excl && r.opcode == REQ_CLEAN_UNIQUE) return "ExclCleanUnique";
      if (r.excl && r.opcode == REQ_MAKE_READ_UNIQUE) return "ExclUniqueRead";
      return flow_of(r.opcode);
    endfunction

    // RespErr of a snoopable exclusive store: EXOK with the unique grant of a
    // passing store, OK with the Comp I or shared grant of a failing one
    function void check_exclusive_err(txn_c t, msg_e kind, resp_err_e err, int resp);
      if (t.flow == "ExclCleanUnique" && kind == M_COMP) begin
        if (resp == int'(RESP_UC) && err != RESP_ERR_EXOK) fail(t, "passing exclusive CleanUnique without EXOK");
        if (resp == int'(RESP_I) && err != RESP_ERR_OK) fail(t, "failing exclusive CleanUnique without OK");
      end
      if (t.flow == "ExclUniqueRead" && kind == M_HDATA) begin
        if (err == RESP_ERR_EXOK && !(resp inside {int'(RESP_UC), int'(RESP_UC_PD)}))
          fail(t, "exclusive MakeReadUnique with EXOK and a shared grant");
        if (resp == int'(RESP_SC) && err != RESP_ERR_OK)
          fail(t, "failing exclusive MakeReadUnique without OK");
      end
    endfunction

    function int key_of(txn_c t);
      return (int'(t.requester) << 8) | int'(t.txn_id);
    endfunction

    function txn_c requester_txn(node_id_t tgt, txn_id_t txn_id, string what);
      int key;
      key = (int'(tgt) << 8) | int'(txn_id);
      if (!by_req.exists(key) || by_req[key].closed) begin
        fail(null, $sformatf("%s to node %0d TxnID %0h, which has no open request", what, tgt,
                             txn_id));
        return null;
      end
      return by_req[key];
    endfunction

    // RespErr a response of the slice may carry
    function void check_resp_err(txn_c t, resp_err_e err, string what);
      case (err)
        RESP_ERR_EXOK: if (!t.req.excl) fail(t, {what, " with EXOK on a non-exclusive request"});
        RESP_ERR_NDERR: begin
          t.nderr = 1'b1;
          if (t.flow != "ErrorResponder") fail(t, {what, " with NDERR on a well-formed request"});
        end
        default: ;
      endcase
      if (t.flow == "ErrorResponder" && err != RESP_ERR_NDERR) fail(t, {what, " without NDERR"});
    endfunction

    function void on_tx_rsp(rsp_flit_t f);
      txn_c t;
      msg_e kind;
      if (f.src_id != HOME) fail(null, "response with a foreign SrcID");
      if (f.opcode == RSP_PCRD_GRANT) begin
        int key;
        key = (int'(f.tgt_id) << 2) | int'(f.qos[3:2]);
        if (f.txn_id != '0 || f.pcrd_type != 1'b0 || f.qos[1:0] != 2'b00)
          fail(null, "PCrdGrant fields");
        if (!grants_open.exists(key) || grants_open[key] == 0)
          fail(null, $sformatf("PCrdGrant to %0d for class %0d with no retry waiting", f.tgt_id,
                               f.qos[3:2]));
        else grants_open[key]--;
        return;
      end
      t = requester_txn(f.tgt_id, f.txn_id, f.opcode.name());
      if (t == null) return;
      if (trace_on && t.line == trace_line)
        $display("TRACE port at cycle %0d: tx_rsp %s to %0d TxnID %h DBID %h QoS %h", now,
                 f.opcode.name(), f.tgt_id, f.txn_id, f.dbid, f.qos);
      case (f.opcode)
        RSP_RETRY_ACK: kind = M_RETRY;
        RSP_COMP: kind = M_COMP;
        RSP_COMP_DBID_RESP: kind = M_CDBID;
        RSP_DBID_RESP: kind = M_DBID;
        RSP_DBID_RESP_ORD: kind = M_DBIDORD;
        RSP_RESP_SEP_DATA: kind = M_RSEP;
        RSP_COMP_CMO: kind = M_HCMO;
        RSP_PERSIST: kind = M_HPERSIST;
        RSP_COMP_PERSIST: kind = M_HCPERSIST;
        default: begin
          fail(t, $sformatf("response opcode %s is never sent to a requester", f.opcode.name()));
          return;
        end
      endcase
      if (f.qos != t.req.qos) fail(t, $sformatf("%s QoS differs from the request", f.opcode.name()));
      if (kind == M_RETRY) begin
        int key;
        if (!t.req.allow_retry) fail(t, "RetryAck to a re-sent request");
        if (t.events.size() != 1) fail(t, "RetryAck after other messages");
        key = (int'(t.requester) << 2) | int'(t.req.qos[3:2]);
        if (!grants_open.exists(key)) grants_open[key] = 0;
        grants_open[key]++;
        if (t.expect_cond != "") begin
          retry_expect[key_of(t)]      = t.expect_cond;
          retry_mask[key_of(t)]        = t.expect_snoopees;
          retry_has_mask[key_of(t)]    = t.expect_mask;
          t.expect_cond                = "";
          t.expect_mask                = 1'b0;
        end
        t.flow = "Retry";
        record(t, kind, int'(f.resp));
        drop_from_line(t);
        close_txn(t);
        return;
      end
      check_resp_err(t, f.resp_err, f.opcode.name());
      if (t.flow == "ErrorResponder") begin
        if (f.dbid != ERR_DBID) fail(t, "error responder DBID is not 0xFF");
        if ((kind == M_CDBID) != th_ref_pkg::carries_write_data(t.req.opcode))
          fail(t, $sformatf("error responder answers %s with %s", t.req.opcode.name(),
                            f.opcode.name()));
        if (kind == M_CDBID) error_txn[int'(t.requester)] = t;
      end else begin
        take_tracker(t, int'(f.dbid));
      end
      check_exclusive_err(t, kind, f.resp_err, int'(f.resp));
      // A MakeUnique requester may hold the line clean until it writes it.
      if (kind == M_COMP && t.req.opcode == REQ_MAKE_UNIQUE)
        note_dirty(t.line, int'(t.requester), 1'b0);
      record(t, kind, int'(f.resp));
    endfunction

    function void on_tx_dat(dat_flit_t f);
      txn_c t;
      if (f.src_id != HOME) fail(null, "data with a foreign SrcID");
      if (is_subordinate(f.tgt_id)) begin
        mem_op_c op;
        int      key;
        key = (int'(f.tgt_id) << 8) | int'(f.txn_id);
        if (!by_sub_dbid.exists(key)) begin
          fail(null, $sformatf("write data to node %0d DBID %0h, which no DBIDResp gave", f.tgt_id,
                               f.txn_id));
          return;
        end
        op = by_sub_dbid[key];
        if (op.kind != M_DSWR) fail(op.owner, "slice data for a DWT write");
        if (op.sent_data) fail(op.owner, "second data flit for a downstream write");
        if (f.opcode != DAT_NON_COPY_BACK_WR_DATA)
          fail(op.owner, $sformatf("downstream data opcode %s", f.opcode.name()));
        if (op.full && f.be != '1) fail(op.owner, "WriteNoSnpFull data without every byte enabled");
        // A write whose requester enabled no byte goes down as WriteNoSnpPtl
        // with none enabled, which the valid-byte rule allows.
        if (!op.full && f.be == '1) fail(op.owner, "WriteNoSnpPtl data with every byte enabled");
        op.sent_data = 1'b1;
        record_op(op, M_HDATAS, 0);
        return;
      end
      t = requester_txn(f.tgt_id, f.txn_id, f.opcode.name());
      if (t == null) return;
      if (f.opcode != DAT_COMP_DATA) fail(t, $sformatf("data opcode %s to a requester", f.opcode.name()));
      if (f.home_nid != HOME) fail(t, "CompData HomeNID is not the slice");
      if (!is_atomic(t.req.opcode) && f.be != '1) fail(t, "CompData without every byte enabled");
      if (f.qos != t.req.qos) fail(t, "CompData QoS differs from the request");
      check_resp_err(t, f.resp_err, "CompData");
      check_exclusive_err(t, M_HDATA, f.resp_err, int'(f.resp));
      take_tracker(t, int'(f.dbid));
      note_grant(t, f.resp);
      record(t, M_HDATA, int'(f.resp));
    endfunction

    // Response or data from a cluster or subordinate at the slice port
    function void on_rx_rsp(rsp_flit_t f);
      if (is_subordinate(f.src_id)) begin
        mem_op_c op;
        if (!by_mem.exists(int'(f.txn_id))) begin
          fail(null, $sformatf("subordinate response %s for TxnID %0h, never sent", f.opcode.name(),
                               f.txn_id));
          return;
        end
        op = by_mem[int'(f.txn_id)];
        if (f.src_id != op.sub) fail(op.owner, "subordinate response from another node");
        if (f.resp_err != RESP_ERR_OK) op.owner.error_seen = 1'b1;
        case (f.opcode)
          RSP_READ_RECEIPT: begin
            if (!(op.kind inside {M_DSREAD, M_DSDMT, M_DSSEP}) || op.got_receipt)
              fail(op.owner, "ReadReceipt not expected");
            op.got_receipt = 1'b1;
            record_op(op, M_SRR, 0);
          end
          RSP_DBID_RESP, RSP_COMP_DBID_RESP, RSP_COMP: begin
            if (op.kind == M_DSDWT && f.opcode != RSP_COMP)
              fail(op.owner, "DBIDResp to the slice for a DWT write");
            if (!(op.kind inside {M_DSWR, M_DSDWT})) fail(op.owner, "write response for a read");
            if (f.opcode != RSP_COMP) begin
              if (op.got_dbid) fail(op.owner, "second DBIDResp");
              op.got_dbid = 1'b1;
              op.dbid     = int'(f.dbid);
              by_sub_dbid[(int'(op.sub) << 8) | int'(f.dbid)] = op;
              record_op(op, M_SDBID, 0);
            end
            if (f.opcode != RSP_DBID_RESP) begin
              if (op.got_comp) fail(op.owner, "second Comp");
              if (op.kind == M_DSDWT && !op.sent_data) fail(op.owner, "DWT Comp before the data");
              if (op.kind == M_DSWR && f.resp != RESP_I) fail(op.owner, "write Comp with Resp");
              op.got_comp = 1'b1;
              record_op(op, M_SCOMP, int'(f.resp));
            end
          end
          RSP_COMP_CMO, RSP_PERSIST, RSP_COMP_PERSIST: begin
            if (op.kind != M_DSCSPS) fail(op.owner, "persist response for another request");
            if (f.opcode != RSP_PERSIST) begin
              if (op.got_cmo) fail(op.owner, "second CompCMO");
              op.got_cmo = 1'b1;
              record_op(op, M_SCMO, 0);
            end
            if (f.opcode != RSP_COMP_CMO) begin
              if (op.got_persist) fail(op.owner, "second Persist");
              op.got_persist = 1'b1;
              record_op(op, M_SPERSIST, 0);
            end
          end
          default: fail(op.owner, $sformatf("subordinate response %s", f.opcode.name()));
        endcase
        return;
      end

      case (f.opcode)
        RSP_SNP_RESP: on_snoop_answer(f.src_id, int'(f.txn_id), 0, f.resp, f.fwd_state);
        RSP_SNP_RESP_FWDED: on_snoop_answer(f.src_id, int'(f.txn_id), 3, f.resp, f.fwd_state);
        RSP_COMP_ACK: begin
          if (f.txn_id >= MEM_TXN_BASE) begin
            mem_op_c op;
            if (!by_mem.exists(int'(f.txn_id)) || by_mem[int'(f.txn_id)].kind != M_DSDMT) begin
              fail(null, $sformatf("CompAck from %0d for TxnID %0h, no DMT read", f.src_id, f.txn_id));
              return;
            end
            op = by_mem[int'(f.txn_id)];
            if (op.got_ack || !op.got_data) fail(op.owner, "DMT CompAck out of turn");
            if (f.src_id != op.owner.requester) fail(op.owner, "DMT CompAck from another node");
            op.got_ack = 1'b1;
            record(op.owner, M_ACKM, 0);
          end else begin
            txn_c t;
            if (!by_tracker.exists(int'(f.txn_id)) || by_tracker[int'(f.txn_id)].closed) begin
              fail(null, $sformatf("CompAck from %0d for tracker %0h, no open transaction",
                                   f.src_id, f.txn_id));
              return;
            end
            t = by_tracker[int'(f.txn_id)];
            if (f.src_id != t.requester) fail(t, $sformatf("CompAck from node %0d", f.src_id));
            else t.tracker_known = 1'b1;
            if (!t.exp_ack) fail(t, "CompAck without ExpCompAck");
            record(t, M_ACK, 0);
          end
        end
        default: fail(null, $sformatf("response %s from cluster %0d", f.opcode.name(), f.src_id));
      endcase
    endfunction

    function void on_rx_dat(dat_flit_t f);
      txn_c t;
      logic to_error;
      // A subordinate's data never carries TxnID 0xFF (2.9), so write data
      // to DBID 0xFF is the error responder's, whatever node sent it.
      to_error = f.txn_id == ERR_DBID &&
          f.opcode inside {DAT_NON_COPY_BACK_WR_DATA, DAT_NCB_WR_DATA_COMP_ACK,
                           DAT_WRITE_DATA_CANCEL, DAT_COPY_BACK_WR_DATA};
      if (is_subordinate(f.src_id) && !to_error) begin
        mem_op_c op;
        if (!by_mem.exists(int'(f.txn_id))) begin
          fail(null, $sformatf("subordinate data for TxnID %0h, never sent", f.txn_id));
          return;
        end
        op = by_mem[int'(f.txn_id)];
        if (f.opcode != DAT_COMP_DATA || op.kind != M_DSREAD || op.got_data)
          fail(op.owner, $sformatf("subordinate data %s not expected", f.opcode.name()));
        if (f.resp_err != RESP_ERR_OK || f.poison != '0) op.owner.error_seen = 1'b1;
        op.got_data = 1'b1;
        record_op(op, M_SDATAH, int'(f.resp));
        return;
      end

      case (f.opcode)
        DAT_SNP_RESP_DATA: on_snoop_answer(f.src_id, int'(f.txn_id), 1, f.resp, RESP_I);
        DAT_SNP_RESP_DATA_PTL: on_snoop_answer(f.src_id, int'(f.txn_id), 2, f.resp, RESP_I);
        DAT_NON_COPY_BACK_WR_DATA, DAT_NCB_WR_DATA_COMP_ACK, DAT_WRITE_DATA_CANCEL,
        DAT_COPY_BACK_WR_DATA: begin
          line_be_t window;
          if (f.txn_id == ERR_DBID) begin
            if (!error_txn.exists(int'(f.src_id))) begin
              fail(null, $sformatf("data from %0d to DBID 0xFF with no error answer", f.src_id));
              return;
            end
            t = error_txn[int'(f.src_id)];
            error_txn.delete(int'(f.src_id));
          end else begin
            if (!by_tracker.exists(int'(f.txn_id)) || by_tracker[int'(f.txn_id)].closed) begin
              fail(null, $sformatf("write data from %0d for tracker %0h, no open transaction",
                                   f.src_id, f.txn_id));
              return;
            end
            t = by_tracker[int'(f.txn_id)];
          end
          if (f.src_id != t.requester) fail(t, $sformatf("write data from node %0d", f.src_id));
          window = window_of(t.req);
          if (t.flow == "ErrorResponder") begin
            record(t, f.opcode == DAT_COPY_BACK_WR_DATA ? M_CBDATA :
                   f.opcode == DAT_WRITE_DATA_CANCEL ? M_WCANCEL : M_WDATA, int'(f.resp));
            return;
          end
          case (f.opcode)
            DAT_WRITE_DATA_CANCEL: begin
              if (f.be != '0) fail(t, "WriteDataCancel with bytes enabled");
              record(t, M_WCANCEL, 0);
            end
            DAT_COPY_BACK_WR_DATA: begin
              if (!is_copy_back(t.req.opcode) && t.flow != "ErrorResponder")
                fail(t, "CopyBackWrData for a request that is no copy-back");
              if (f.resp == RESP_I && f.be != '0) fail(t, "CopyBackWrData Resp I with bytes enabled");
              if (f.resp != RESP_I && t.req.opcode != REQ_WRITE_BACK_PTL && f.be != '1)
                fail(t, "full copy-back without every byte enabled");
              note_dirty(t.line, int'(t.requester), 1'b0);
              record(t, M_CBDATA, int'(f.resp));
            end
            default: begin
              if (is_copy_back(t.req.opcode)) fail(t, "NonCopyBackWrData for a copy-back");
              if ((f.be & ~window) != '0) fail(t, "write data BE outside the window");
              if ((line_sized(t.req.opcode) || is_atomic(t.req.opcode)) && f.be != window)
                fail(t, "write data BE not the whole window");
              record(t, M_WDATA, 0);
              if (f.opcode == DAT_NCB_WR_DATA_COMP_ACK) begin
                if (!t.exp_ack) fail(t, "NCBWrDataCompAck without ExpCompAck");
                record(t, M_ACK, 0);
              end
            end
          endcase
        end
        default: fail(null, $sformatf("data %s from cluster %0d", f.opcode.name(), f.src_id));
      endcase
    endfunction

    // ---------------------------------------------------------------------------
    // Messages between nodes, seen at their targets
    // ---------------------------------------------------------------------------

    function void on_node_rsp(rsp_flit_t f);
      txn_c    t;
      mem_op_c op;
      int      found;
      if (f.src_id == HOME || f.tgt_id == HOME) return;
      if (!(is_subordinate(f.src_id) && f.opcode == RSP_DBID_RESP)) begin
        fail(null, $sformatf("response %s from %0d to %0d", f.opcode.name(), f.src_id, f.tgt_id));
        return;
      end
      t = requester_txn(f.tgt_id, f.txn_id, "subordinate DBIDResp");
      if (t == null) return;
      found = -1;
      foreach (t.mem_ids[i])
      if (by_mem.exists(t.mem_ids[i]) && by_mem[t.mem_ids[i]].owner == t &&
          by_mem[t.mem_ids[i]].kind == M_DSDWT && by_mem[t.mem_ids[i]].sub == f.src_id)
        found = t.mem_ids[i];
      if (found < 0) begin
        fail(t, "subordinate DBIDResp without a DWT write");
        return;
      end
      op = by_mem[found];
      if (op.got_dbid) fail(t, "second DWT DBIDResp");
      op.got_dbid = 1'b1;
      op.dbid     = int'(f.dbid);
      by_sub_dbid[(int'(op.sub) << 8) | int'(f.dbid)] = op;
      record(t, M_SDBIDR, 0);
    endfunction

    function void on_node_dat(dat_flit_t f);
      txn_c t;
      if (f.src_id == HOME || f.tgt_id == HOME) return;
      if (is_subordinate(f.tgt_id)) begin
        mem_op_c op;
        int      key;
        key = (int'(f.tgt_id) << 8) | int'(f.txn_id);
        if (!by_sub_dbid.exists(key) || by_sub_dbid[key].kind != M_DSDWT) begin
          fail(null, $sformatf("data from %0d to node %0d DBID %0h, no DWT DBIDResp", f.src_id,
                               f.tgt_id, f.txn_id));
          return;
        end
        op = by_sub_dbid[key];
        t  = op.owner;
        if (f.src_id != t.requester) fail(t, "DWT data from another node");
        if (op.sent_data) fail(t, "second DWT data flit");
        op.sent_data = 1'b1;
        if (f.opcode == DAT_WRITE_DATA_CANCEL) begin
          if (f.be != '0) fail(t, "WriteDataCancel with bytes enabled");
          record(t, M_RCANCELS, 0);
        end else begin
          if (!(f.opcode inside {DAT_NON_COPY_BACK_WR_DATA, DAT_NCB_WR_DATA_COMP_ACK}))
            fail(t, $sformatf("DWT data opcode %s", f.opcode.name()));
          if (f.opcode == DAT_NCB_WR_DATA_COMP_ACK) fail(t, "NCBWrDataCompAck sent to a subordinate");
          if ((f.be & ~window_of(t.req)) != '0) fail(t, "DWT data BE outside the window");
          if (line_sized(t.req.opcode) && f.be != '1) fail(t, "full DWT data without every byte");
          record(t, M_RDATAS, 0);
        end
        return;
      end

      t = requester_txn(f.tgt_id, f.txn_id, f.opcode.name());
      if (t == null) return;
      if (f.home_nid != HOME) fail(t, $sformatf("%s HomeNID %0d", f.opcode.name(), f.home_nid));
      if (is_subordinate(f.src_id)) begin
        // by the request's own reads, as the entry may already be reused
        mem_op_c op;
        op = null;
        foreach (t.ops[i])
        if (t.ops[i].m == int'(f.dbid) && t.ops[i].kind inside {M_DSDMT, M_DSSEP} &&
            t.ops[i].sub == f.src_id && !t.ops[i].got_data && op == null)
          op = t.ops[i];
        if (op == null) begin
          fail(t, $sformatf("subordinate data with DBID %0h, no DMT or Sep read", f.dbid));
          return;
        end
        if (op.got_data) fail(t, "second subordinate data flit");
        op.got_data = 1'b1;
        if (op.kind == M_DSDMT && f.opcode != DAT_COMP_DATA) fail(t, "DMT data is not CompData");
        if (op.kind == M_DSSEP && f.opcode != DAT_DATA_SEP_RESP) fail(t, "Sep data is not DataSepResp");
        note_grant(t, f.resp);
        record(t, op.kind == M_DSDMT ? M_SDMT : M_SSEP, int'(f.resp));
      end else begin
        if (f.opcode != DAT_COMP_DATA) fail(t, $sformatf("cluster sent %s", f.opcode.name()));
        if (!t.snoop_op.exists(int'(f.src_id)) || !forwarding(snp_opcode_e'(t.snoop_op[int'(f.src_id)])))
          fail(t, $sformatf("CompData from cluster %0d, which got no forwarding snoop", f.src_id));
        if (int'(f.dbid) != t.tracker) fail(t, "DCT CompData DBID is not the snoop TxnID");
        if (f.be != '1) fail(t, "DCT CompData without every byte enabled");
        note_grant(t, f.resp);
        record(t, M_ODATA, int'(f.resp));
      end
    endfunction

    function void clear_all();
      by_req.delete();
      by_req_all.delete();
      by_tracker.delete();
      pending.delete();
      by_wb.delete();
      next_holder.delete();
      by_mem.delete();
      by_sub_dbid.delete();
      by_line.delete();
      open_txns.delete();
      error_txn.delete();
      grants_open.delete();
      expect_q.delete();
      expect_mask_q.delete();
      expect_has_mask_q.delete();
      retry_expect.delete();
      ambiguous.delete();
    endfunction

    // ---------------------------------------------------------------------------
    // Test interface
    // ---------------------------------------------------------------------------

    // The next request of a cluster must take this condition of its flow. A
    // nonzero mask also names the clusters it must snoop.
    function void expect_next(int requester, string cond, presence_t snoopees = '0,
                                        logic check_snoopees = 1'b0);
      expect_q[requester].push_back(cond);
      expect_mask_q[requester].push_back(snoopees);
      expect_has_mask_q[requester].push_back(check_snoopees);
    endfunction

    // Close every transaction, report counts and return the number of errors.
    function int final_check(string test);
      string keys[$];
      foreach (open_txns[i]) begin
        close_txn(open_txns[i]);
        drop_from_line(open_txns[i]);
      end
      drop_closed();
      foreach (expect_q[c])
      if (expect_q[c].size() > 0) begin
        errors++;
        $display("ERROR seq: %0d expected transactions of cluster %0d never seen", expect_q[c].size(),
                 c);
      end
      foreach (grants_open[key])
      if (grants_open[key] != 0)
        $display("seq: node %0d class %0d ends with %0d retries not granted", key >> 2, key & 3,
                 grants_open[key]);
      foreach (counts[key]) keys.push_back(key);
      keys.sort();
      foreach (keys[i]) $display("%s: seq %-56s %0d", test, keys[i], counts[keys[i]]);
      $display("%s: seq %0d transactions checked, %0d errors, %0d reported only", test, checked,
               errors, reported);
      return errors;
    endfunction


    function new();
      string list;
      string parts[$];
      now = 0;
      trace_on = $value$plusargs("SEQ_TRACE_LINE=%h", trace_line);
      build_tables();
      answers[M_DSREAD] = '{M_SDATAH, M_SRR};
      answers[M_DSWR]   = '{M_SDBID, M_SCOMP, M_HDATAS};
      answers[M_DSCSPS] = '{M_SCMO, M_SPERSIST};
      if (table_errors != 0) $fatal(1, "seq: %0d errors in the sequence tables", table_errors);
      if ($value$plusargs("SEQ_REPORT_ONLY=%s", list)) begin
        split(list, ",", parts);
        foreach (parts[i]) report_only.push_back(parts[i]);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Per-cycle monitor
  // ---------------------------------------------------------------------------

  seq_checker_c chk;
  int           num_nodes = NODES;

  initial chk = new();

  always @(posedge i_clk) begin
    chk.now = i_cycle;
    if (!i_rst_n) begin
      if (chk.open_txns.size() > 0) chk.clear_all();
      chk.dirty_holder.delete();
    end else begin
      if (i_rx_req_flitv) chk.on_request(req_flit_t'(i_rx_req_flit));
      if (i_tx_req_flitv) chk.on_tx_req(req_flit_t'(i_tx_req_flit));
      if (i_tx_snp_flitv) chk.on_snoop(snp_flit_t'(i_tx_snp_flit));
      if (i_tx_rsp_flitv) chk.on_tx_rsp(rsp_flit_t'(i_tx_rsp_flit));
      if (i_tx_dat_flitv) chk.on_tx_dat(dat_flit_t'(i_tx_dat_flit));
      for (int n = 0; n < num_nodes; n++) begin
        if (i_node_rsp_valid[n]) chk.on_node_rsp(rsp_flit_t'(i_node_rsp_flit[n]));
        if (i_node_dat_valid[n]) chk.on_node_dat(dat_flit_t'(i_node_dat_flit[n]));
      end
      if (i_rx_rsp_flitv) chk.on_rx_rsp(rsp_flit_t'(i_rx_rsp_flit));
      if (i_rx_dat_flitv) chk.on_rx_dat(dat_flit_t'(i_rx_dat_flit));
      if (i_cycle % 1024 == 0) chk.close_idle();
    end
  end

  // ---------------------------------------------------------------------------
  // Test interface
  // ---------------------------------------------------------------------------

  // The next request of a cluster must take this condition of its flow, or
  // one of several separated by '|'. With check_snoopees set, it must snoop
  // exactly the clusters of snoopees.
  function automatic void expect_next(int requester, string cond, presence_t snoopees = '0,
                                      logic check_snoopees = 1'b0);
    chk.expect_next(requester, cond, snoopees, check_snoopees);
  endfunction

  // Close every transaction, report counts and return the number of errors.
  function automatic int final_check(string test);
    return chk.final_check(test);
  endfunction

  function automatic int error_count();
    return chk.errors;
  endfunction

endmodule
