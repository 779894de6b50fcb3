// =============================================================================
// th_tb_checkers.sv : coherence, data and completion checkers
// =============================================================================

module th_tb_checkers
  import th_pkg::*;
  import th_ref_pkg::*;
#(
    parameter int unsigned SF_SETS  = FULL_SF_SETS,
    parameter int unsigned SLC_SETS = FULL_SLC_SETS
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input longint i_cycle
);

  // ---------------------------------------------------------------------------
  // Single writer, multiple readers and model errors
  // ---------------------------------------------------------------------------

  // The mirror is updated on every cluster state change, so checking its error
  // count each cycle covers every line on every cycle. A self-test counts the
  // cycles on which each assertion failed.
  int swmr_fired = 0;
  int model_fired = 0;

  property p_swmr;
    @(posedge i_clk) disable iff (!i_rst_n) swmr_errors == 0;
  endproperty
  a_swmr :
  assert property (p_swmr)
  else begin
    if (checks_counted) swmr_fired++;
    else $fatal(1, "single writer, multiple readers broken: %s", swmr_message);
  end

  property p_model;
    @(posedge i_clk) disable iff (!i_rst_n) model_errors == 0;
  endproperty
  a_model :
  assert property (p_model)
  else begin
    if (checks_counted) model_fired++;
    else $fatal(1, "reference model: %s", last_error);
  end

  // ---------------------------------------------------------------------------
  // Tag and data array layout
  // ---------------------------------------------------------------------------

  localparam int unsigned SF_SET_W    = $clog2(SF_SETS);
  localparam int unsigned SF_TAG_W    = tag_width(SF_SETS);
  localparam int unsigned SF_ENTRY_W  = 8 + SF_TAG_W + NUM_CLUSTERS + 1 + CLUSTER_W;
  localparam int unsigned SF_ROW_W    = SF_WAYS * SF_ENTRY_W;
  localparam int unsigned SLC_SET_W   = $clog2(SLC_SETS);
  localparam int unsigned SLC_TAG_W   = tag_width(SLC_SETS);
  localparam int unsigned SLC_ENTRY_W = 7 + SLC_TAG_W + 2;
  localparam int unsigned SLC_ROW_W   = SLC_WAYS - 1 + SLC_WAYS * SLC_ENTRY_W;
  localparam int unsigned DATA_WORD_W = 8 + 1 + WORD_BITS;
  localparam int unsigned DATA_ROW_W  = WORDS_PER_LINE * DATA_WORD_W;

  typedef logic [SF_ENTRY_W-1:0] sf_entry_t;
  typedef logic [SLC_ENTRY_W-1:0] slc_entry_t;
  typedef logic [DATA_WORD_W-1:0] data_word_t;

  // Variable loop bounds and entry-sized accesses keep the generated code
  // small, because Verilator unrolls constant loops and copies whole rows
  // word by word at every inlined call.
  int sf_ways = SF_WAYS;
  int slc_ways = SLC_WAYS;
  int words = WORDS_PER_LINE;
  int clusters = NUM_CLUSTERS;

  // Array paths into the slice
`define TB_SF_RAM(b) tb_th_home.u_dut.u_sf.u_array.g_bank[b].u_ram
`define TB_SLC_RAM(b) tb_th_home.u_dut.u_slc.u_array.g_bank[b].u_ram
`define TB_DATA_RAM(b) tb_th_home.u_dut.u_slc.u_data.g_bank[b].u_ram
`define TB_SF_ARRAY tb_th_home.u_dut.u_sf.u_array
`define TB_SLC_ARRAY tb_th_home.u_dut.u_slc.u_array

  // A row still in the bank write buffer is newer than the RAM copy.
  function automatic sf_entry_t sf_entry(int set, int way);
    int bank;
    int row;
    int lsb;
    bank = set % TAG_BANKS;
    row  = set / TAG_BANKS;
    lsb  = way * SF_ENTRY_W;
    if (`TB_SF_ARRAY.wbuf_valid_r[bank] && int'(`TB_SF_ARRAY.wbuf_row_r[bank]) == row)
      return `TB_SF_ARRAY.wbuf_data_r[bank][lsb+:SF_ENTRY_W];
    case (bank)
      0:       return `TB_SF_RAM(0).mem[row][lsb+:SF_ENTRY_W];
      1:       return `TB_SF_RAM(1).mem[row][lsb+:SF_ENTRY_W];
      2:       return `TB_SF_RAM(2).mem[row][lsb+:SF_ENTRY_W];
      default: return `TB_SF_RAM(3).mem[row][lsb+:SF_ENTRY_W];
    endcase
  endfunction

  // Writes go to the RAM copy, so callers wait for the write buffers to drain.
  function automatic void sf_entry_write(int set, int way, sf_entry_t value);
    int bank;
    int row;
    int lsb;
    bank = set % TAG_BANKS;
    row  = set / TAG_BANKS;
    lsb  = way * SF_ENTRY_W;
    case (bank)
      0:       `TB_SF_RAM(0).mem[row][lsb+:SF_ENTRY_W] = value;
      1:       `TB_SF_RAM(1).mem[row][lsb+:SF_ENTRY_W] = value;
      2:       `TB_SF_RAM(2).mem[row][lsb+:SF_ENTRY_W] = value;
      default: `TB_SF_RAM(3).mem[row][lsb+:SF_ENTRY_W] = value;
    endcase
  endfunction

  function automatic slc_entry_t slc_entry(int set, int way);
    int bank;
    int row;
    int lsb;
    bank = set % TAG_BANKS;
    row  = set / TAG_BANKS;
    lsb  = way * SLC_ENTRY_W;
    if (`TB_SLC_ARRAY.wbuf_valid_r[bank] && int'(`TB_SLC_ARRAY.wbuf_row_r[bank]) == row)
      return `TB_SLC_ARRAY.wbuf_data_r[bank][lsb+:SLC_ENTRY_W];
    if (`TB_SLC_ARRAY.wbuf_spare_valid_r && int'(`TB_SLC_ARRAY.wbuf_spare_bank_r) == bank &&
        int'(`TB_SLC_ARRAY.wbuf_spare_row_r) == row)
      return `TB_SLC_ARRAY.wbuf_spare_data_r[lsb+:SLC_ENTRY_W];
    case (bank)
      0:       return `TB_SLC_RAM(0).mem[row][lsb+:SLC_ENTRY_W];
      1:       return `TB_SLC_RAM(1).mem[row][lsb+:SLC_ENTRY_W];
      2:       return `TB_SLC_RAM(2).mem[row][lsb+:SLC_ENTRY_W];
      default: return `TB_SLC_RAM(3).mem[row][lsb+:SLC_ENTRY_W];
    endcase
  endfunction

  function automatic void slc_entry_write(int set, int way, slc_entry_t value);
    int bank;
    int row;
    int lsb;
    bank = set % TAG_BANKS;
    row  = set / TAG_BANKS;
    lsb  = way * SLC_ENTRY_W;
    case (bank)
      0:       `TB_SLC_RAM(0).mem[row][lsb+:SLC_ENTRY_W] = value;
      1:       `TB_SLC_RAM(1).mem[row][lsb+:SLC_ENTRY_W] = value;
      2:       `TB_SLC_RAM(2).mem[row][lsb+:SLC_ENTRY_W] = value;
      default: `TB_SLC_RAM(3).mem[row][lsb+:SLC_ENTRY_W] = value;
    endcase
  endfunction

  function automatic data_word_t data_word(int set, int way, int word);
    int bank;
    int index;
    int lsb;
    bank  = set % DATA_BANKS;
    index = (set / DATA_BANKS) * SLC_WAYS + way;
    lsb   = word * DATA_WORD_W;
    case (bank)
      0:      return `TB_DATA_RAM(0).mem[index][lsb+:DATA_WORD_W];
      1:      return `TB_DATA_RAM(1).mem[index][lsb+:DATA_WORD_W];
      2:      return `TB_DATA_RAM(2).mem[index][lsb+:DATA_WORD_W];
      3:      return `TB_DATA_RAM(3).mem[index][lsb+:DATA_WORD_W];
      4:      return `TB_DATA_RAM(4).mem[index][lsb+:DATA_WORD_W];
      5:      return `TB_DATA_RAM(5).mem[index][lsb+:DATA_WORD_W];
      6:      return `TB_DATA_RAM(6).mem[index][lsb+:DATA_WORD_W];
      7:      return `TB_DATA_RAM(7).mem[index][lsb+:DATA_WORD_W];
      8:      return `TB_DATA_RAM(8).mem[index][lsb+:DATA_WORD_W];
      9:      return `TB_DATA_RAM(9).mem[index][lsb+:DATA_WORD_W];
      10:     return `TB_DATA_RAM(10).mem[index][lsb+:DATA_WORD_W];
      11:     return `TB_DATA_RAM(11).mem[index][lsb+:DATA_WORD_W];
      12:     return `TB_DATA_RAM(12).mem[index][lsb+:DATA_WORD_W];
      13:     return `TB_DATA_RAM(13).mem[index][lsb+:DATA_WORD_W];
      14:     return `TB_DATA_RAM(14).mem[index][lsb+:DATA_WORD_W];
      default:return `TB_DATA_RAM(15).mem[index][lsb+:DATA_WORD_W];
    endcase
  endfunction

  function automatic void data_word_write(int set, int way, int word, data_word_t value);
    int bank;
    int index;
    int lsb;
    bank  = set % DATA_BANKS;
    index = (set / DATA_BANKS) * SLC_WAYS + way;
    lsb   = word * DATA_WORD_W;
    case (bank)
      0:      `TB_DATA_RAM(0).mem[index][lsb+:DATA_WORD_W] = value;
      1:      `TB_DATA_RAM(1).mem[index][lsb+:DATA_WORD_W] = value;
      2:      `TB_DATA_RAM(2).mem[index][lsb+:DATA_WORD_W] = value;
      3:      `TB_DATA_RAM(3).mem[index][lsb+:DATA_WORD_W] = value;
      4:      `TB_DATA_RAM(4).mem[index][lsb+:DATA_WORD_W] = value;
      5:      `TB_DATA_RAM(5).mem[index][lsb+:DATA_WORD_W] = value;
      6:      `TB_DATA_RAM(6).mem[index][lsb+:DATA_WORD_W] = value;
      7:      `TB_DATA_RAM(7).mem[index][lsb+:DATA_WORD_W] = value;
      8:      `TB_DATA_RAM(8).mem[index][lsb+:DATA_WORD_W] = value;
      9:      `TB_DATA_RAM(9).mem[index][lsb+:DATA_WORD_W] = value;
      10:     `TB_DATA_RAM(10).mem[index][lsb+:DATA_WORD_W] = value;
      11:     `TB_DATA_RAM(11).mem[index][lsb+:DATA_WORD_W] = value;
      12:     `TB_DATA_RAM(12).mem[index][lsb+:DATA_WORD_W] = value;
      13:     `TB_DATA_RAM(13).mem[index][lsb+:DATA_WORD_W] = value;
      14:     `TB_DATA_RAM(14).mem[index][lsb+:DATA_WORD_W] = value;
      default:`TB_DATA_RAM(15).mem[index][lsb+:DATA_WORD_W] = value;
    endcase
  endfunction
`undef TB_SF_RAM
`undef TB_SLC_RAM
`undef TB_DATA_RAM
`undef TB_SF_ARRAY
`undef TB_SLC_ARRAY

  // ---------------------------------------------------------------------------
  // Line lookup
  // ---------------------------------------------------------------------------

  function automatic int sf_set_of(line_addr_t addr);
    return int'(addr & line_addr_t'(SF_SETS - 1));
  endfunction

  function automatic int slc_set_of(line_addr_t addr);
    return int'(addr & line_addr_t'(SLC_SETS - 1));
  endfunction

  // SF way holding a line, or -1, with its presence vector
  function automatic int sf_way(line_addr_t addr, output presence_t presence);
    sf_entry_t entry;
    int        set;
    set      = sf_set_of(addr);
    presence = '0;
    for (int w = 0; w < sf_ways; w++) begin
      entry = sf_entry(set, w);
      if (entry[CLUSTER_W+1+:NUM_CLUSTERS] != '0 &&
          entry[CLUSTER_W+1+NUM_CLUSTERS+:SF_TAG_W] == SF_TAG_W'(addr >> SF_SET_W)) begin
        presence = entry[CLUSTER_W+1+:NUM_CLUSTERS];
        return w;
      end
    end
    return -1;
  endfunction

  // SF owner recorded for a line, or -1 for none
  function automatic int sf_owner(line_addr_t addr);
    presence_t listed;
    sf_entry_t entry;
    int        way;
    way = sf_way(addr, listed);
    if (way < 0) return -1;
    entry = sf_entry(sf_set_of(addr), way);
    return entry[CLUSTER_W] ? int'(entry[CLUSTER_W-1:0]) : -1;
  endfunction

  // SLC way holding a line, or -1
  function automatic int slc_way(line_addr_t addr, output logic dirty);
    slc_entry_t entry;
    int         set;
    set   = slc_set_of(addr);
    dirty = 1'b0;
    for (int w = 0; w < slc_ways; w++) begin
      entry = slc_entry(set, w);
      if (entry[1] && entry[2+:SLC_TAG_W] == SLC_TAG_W'(addr >> SLC_SET_W)) begin
        dirty = entry[0];
        return w;
      end
    end
    return -1;
  endfunction

  // Data and poison of an SLC way, check bits ignored
  function automatic line_t slc_line(line_addr_t addr, int way, output line_poison_t poison);
    data_word_t word;
    line_t      value;
    int         set;
    set    = slc_set_of(addr);
    value  = '0;
    poison = '0;
    for (int w = 0; w < words; w++) begin
      word = data_word(set, way, w);
      value[w*WORD_BITS+:WORD_BITS] = word[WORD_BITS-1:0];
      poison[w] = word[WORD_BITS];
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Snoop-filter superset
  // ---------------------------------------------------------------------------

  // Under traffic a snoop decided at P3 reaches its cluster some cycles after
  // the SF row dropped the cluster, so a missing bit is only reported once it
  // has been seen at three checks in a row. Checks at quiet points are exact.
  int     sf_checks = 0;
  int     sf_lines_checked = 0;
  int     sf_suspect[line_addr_t];

  function automatic void check_sf_superset(bit quiet = 1'b1);
    int suspects[line_addr_t];
    foreach (cluster_state[addr]) begin
      presence_t held;
      presence_t listed;
      logic      hit;
      held = holders(addr);
      if (held == '0) continue;
      hit = sf_way(addr, listed) >= 0;
      sf_lines_checked++;
      if (hit && (held & ~listed) == '0) continue;
      if (!quiet) begin
        suspects[addr] = sf_suspect.exists(addr) ? sf_suspect[addr] + 1 : 1;
        if (suspects[addr] < 3) continue;
      end
      if (!hit) $fatal(1, "SF superset: line %h held by %h has no SF entry", addr, held);
      $fatal(1, "SF superset: line %h held by %h, SF lists %h", addr, held, listed);
    end
    sf_suspect = suspects;
    sf_checks++;
  endfunction

  // ---------------------------------------------------------------------------
  // Snoop-filter superset at random cycles
  // ---------------------------------------------------------------------------

  // The SF row is written at P3 to its final state, so a cluster that holds
  // a line must be listed at every cycle except in two windows. While its
  // own copy-back or eviction is open, the pass has already removed it. After
  // a P3 that decided an invalidating snoop to it, the snoop may still be
  // queued or on the link. A missing bit is excused at once in the first
  // window or while such a snoop is in flight, and otherwise only if such a
  // snoop leaves the slice within sf_snoop_window cycles of the check.
  typedef struct {
    line_addr_t addr;
    int         cluster;
    longint     at;
  } sf_pending_t;

  bit          sf_random_enabled;
  int          sf_snoop_window;
  int          sf_random_checks = 0;
  int          sf_random_lines = 0;
  int          sf_random_excused = 0;
  int          sf_random_busy = 0;
  longint      sf_next_check;
  int          sf_inval_flight [line_addr_t] [NUM_CLUSTERS];
  longint      sf_inval_sent   [line_addr_t] [NUM_CLUSTERS];
  sf_pending_t sf_pending      [$];

  initial begin
    sf_random_enabled = $test$plusargs("SF_RANDOM_CHECK");
    if (!$value$plusargs("SF_SNOOP_WINDOW=%d", sf_snoop_window)) sf_snoop_window = 5000;
    sf_next_check = 0;
  end

  function automatic logic sf_invalidating(snp_opcode_e opcode);
    return opcode inside {SNP_UNIQUE, SNP_UNIQUE_FWD, SNP_CLEAN_INVALID, SNP_MAKE_INVALID,
                          SNP_UNIQUE_STASH, SNP_MAKE_INVALID_STASH};
  endfunction

  function automatic logic sf_copy_back_open(int c, line_addr_t addr);
    req_opcode_e opcode;
    if (!tb_th_home.u_cluster.line_busy(c, addr)) return 1'b0;
    opcode = tb_th_home.u_cluster.txn[c][tb_th_home.u_cluster.busy[c][addr]].req.opcode;
    return is_copy_back(opcode) || opcode == REQ_EVICT;
  endfunction

  function automatic logic sf_snoop_flying(int c, line_addr_t addr);
    if (!sf_inval_flight.exists(addr)) return 1'b0;
    return sf_inval_flight[addr][c] > 0;
  endfunction

  function automatic void check_sf_now();
    foreach (cluster_state[addr]) begin
      presence_t held;
      presence_t listed;
      held = holders(addr);
      if (held == '0) continue;
      if (sf_way(addr, listed) < 0) listed = '0;
      sf_random_lines++;
      for (int c = 0; c < clusters; c++) begin
        if (!held[c] || listed[c]) continue;
        if (sf_copy_back_open(c, addr) || sf_snoop_flying(c, addr)) begin
          sf_random_excused++;
          continue;
        end
        sf_pending.push_back('{addr: addr, cluster: c, at: i_cycle});
      end
    end
    sf_random_checks++;
    if (tb_th_home.u_cluster.open_requests() > 0) sf_random_busy++;
  endfunction

  // Pending misses are settled by an invalidating snoop sent at or after the
  // check, or fail once the window has passed.
  function automatic void settle_sf_pending();
    sf_pending_t still[$];
    foreach (sf_pending[i]) begin
      sf_pending_t p;
      p = sf_pending[i];
      if (sf_inval_sent.exists(p.addr) && sf_inval_sent[p.addr][p.cluster] >= p.at) begin
        sf_random_excused++;
        continue;
      end
      if (i_cycle - p.at > longint'(sf_snoop_window))
        $fatal(1, "SF superset at cycle %0d: cluster %0d holds line %h, the SF does not list it, and no invalidating snoop followed within %0d cycles",
               p.at, p.cluster, p.addr, sf_snoop_window);
      still.push_back(p);
    end
    sf_pending = still;
  endfunction

  function automatic void sf_track_snoops();
    snp_flit_t sent;
    sent = snp_flit_t'(tb_th_home.tx_snp_flit);
    if (tb_th_home.tx_snp_flitv && is_cluster(sent.tgt_id) && sf_invalidating(sent.opcode)) begin
      if (!sf_inval_flight.exists(sent.addr))
        for (int c = 0; c < clusters; c++) begin
          sf_inval_flight[sent.addr][c] = 0;
          sf_inval_sent[sent.addr][c]   = -1;
        end
      sf_inval_flight[sent.addr][sent.tgt_id]++;
      sf_inval_sent[sent.addr][sent.tgt_id] = i_cycle;
    end
    for (int c = 0; c < clusters; c++) begin
      snp_flit_t got;
      if (!tb_th_home.cl_snp_valid_in[c]) continue;
      got = snp_flit_t'(tb_th_home.cl_snp_flit_in[c]);
      if (sf_invalidating(got.opcode) && sf_inval_flight.exists(got.addr) &&
          sf_inval_flight[got.addr][c] > 0)
        sf_inval_flight[got.addr][c]--;
    end
  endfunction

  function automatic void start_sf_random_check();
    sf_random_enabled = 1'b1;
  endfunction

  // Checker self-test: +SF_RANDOM_SELFTEST=n clears a held line's SF entry
  // at cycle n, which the random-cycle check must report.
  longint sf_selftest_at;

  initial begin
    if (!$value$plusargs("SF_RANDOM_SELFTEST=%d", sf_selftest_at)) sf_selftest_at = -1;
  end

  always @(posedge i_clk) begin
    if (i_rst_n && sf_random_enabled && i_cycle == sf_selftest_at) corrupt_sf();
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      sf_pending.delete();
      sf_inval_flight.delete();
      sf_inval_sent.delete();
    end else if (sf_random_enabled) begin
      if (i_cycle >= sf_next_check) begin
        check_sf_now();
        sf_next_check = i_cycle + longint'($urandom_range(400, 40));
      end
      sf_track_snoops();
      if (sf_pending.size() > 0) settle_sf_pending();
    end
  end

  final begin
    if (sf_random_enabled)
      $display("SF random-cycle check: %0d checks (%0d with requests open) over %0d lines, %0d misses excused, %0d open",
               sf_random_checks, sf_random_busy, sf_random_lines, sf_random_excused,
               sf_pending.size());
  end

  // At the end of a test, a random-cycle check that never ran under traffic
  // fails, and so does a run with +EXPECT_RACES that drew no silent
  // eviction or no snoop meeting a copy-back.
  initial begin
    @(tb_th_home.finish_start);
    if (sf_random_enabled && sf_random_busy == 0)
      $fatal(1, "SF random-cycle check: no check ran while requests were open");
    if ($test$plusargs("EXPECT_RACES") &&
        (tb_th_home.u_cluster.silent_evictions == 0 || tb_th_home.u_cluster.copy_back_races == 0 ||
         tb_th_home.u_cluster.copy_backs_lost == 0))
      $fatal(1, "races not reached: %0d silent evictions, %0d snoops met a copy-back, %0d copy-backs in I",
             tb_th_home.u_cluster.silent_evictions, tb_th_home.u_cluster.copy_back_races,
             tb_th_home.u_cluster.copy_backs_lost);
  end

  // ---------------------------------------------------------------------------
  // Final image
  // ---------------------------------------------------------------------------

  // The first failure is kept with the line and the data found there
  int         image_errors = 0;
  string      image_message = "";
  line_addr_t image_line;
  line_t      image_held;

  function automatic void image_fail(line_addr_t addr, line_t held, string message);
    image_errors++;
    if (image_errors == 1) begin
      image_message = message;
      image_line    = addr;
      image_held    = held;
    end
    if (checks_counted) $display("ERROR %s", message);
    else $fatal(1, "%s", message);
  endfunction

  // Every touched line must end with its latest version wherever it is held:
  // each valid cluster copy, and the dirty owner copy if there is one.
  function automatic int check_cluster_copies();
    int lines = 0;
    if (pending_writes() != 0)
      image_fail('0, '0, $sformatf("final image: %0d writes never completed", pending_writes()));
    foreach (line_order[addr]) begin
      for (int c = 0; c < clusters; c++) begin
        if (cs_valid(
                tb_th_home.u_cluster.peek_state(c, addr)
            ) && !latest_matches(
                addr, tb_th_home.u_cluster.peek_image(c, addr)
            ))
          image_fail(addr, tb_th_home.u_cluster.peek_image(c, addr),
                     $sformatf("final image: cluster %0d holds line %h with stale data", c, addr));
      end
      lines++;
    end
    return lines;
  endfunction

  // With no dirty cluster copy, an SLC copy (clean or dirty) and, without a
  // dirty SLC copy, the subordinate must hold the latest version.
  int image_lines = 0;
  int image_slc_lines = 0;

  function automatic void check_memory_image();
    foreach (line_order[addr]) begin
      logic         dirty_copy;
      logic         slc_dirty;
      int           way;
      line_t        held;
      line_poison_t poison;
      dirty_copy = 1'b0;
      for (int c = 0; c < clusters; c++)
      dirty_copy |= cs_dirty(tb_th_home.u_cluster.peek_state(c, addr));
      if (dirty_copy) continue;
      image_lines++;
      way = slc_way(addr, slc_dirty);
      if (way >= 0) begin
        image_slc_lines++;
        held = slc_line(addr, way, poison);
        if (poison != '0)
          image_fail(addr, held,
                     $sformatf("final memory image: SLC line %h poisoned (%b)", addr, poison));
        if (held != current_data(addr)) begin
          $display("final memory image: SLC line %h holds  %h", addr, held);
          $display("final memory image: model line %h is   %h", addr, current_data(addr));
          image_fail(addr, held, $sformatf("final memory image: SLC %s line %h differs from the model",
                                           slc_dirty ? "dirty" : "clean", addr));
        end
      end
      if ((way < 0 || !slc_dirty) && tb_th_home.u_sub.peek(addr) != current_data(addr)) begin
        $display("final memory image: memory line %h holds %h", addr, tb_th_home.u_sub.peek(addr));
        $display("final memory image: model line %h is     %h", addr, current_data(addr));
        image_fail(addr, tb_th_home.u_sub.peek(addr),
                   $sformatf("final memory image: memory line %h differs from the model", addr));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checker self-test corruption
  // ---------------------------------------------------------------------------

  // Clear the presence of the first held line in its SF entry.
  function automatic void corrupt_sf();
    foreach (cluster_state[addr]) begin
      presence_t listed;
      sf_entry_t entry;
      int        way;
      way = sf_way(addr, listed);
      if (holders(addr) == '0 || way < 0) continue;
      entry = sf_entry(sf_set_of(addr), way);
      entry[CLUSTER_W+1+:NUM_CLUSTERS] = '0;
      sf_entry_write(sf_set_of(addr), way, entry);
      $display("checker self-test: SF entry of line %h cleared", addr);
      return;
    end
  endfunction

  // Flip one data bit of the first touched line held in the SLC.
  function automatic void corrupt_image();
    foreach (line_order[addr]) begin
      if (slc_way(addr, dirty_scratch) < 0) continue;
      void'(flip_data_bit(addr, 0, 3));
      $display("checker self-test: SLC data of line %h flipped", addr);
      return;
    end
    $display("checker self-test: no SLC line to corrupt");
  endfunction

  // ---------------------------------------------------------------------------
  // Fault injection
  // ---------------------------------------------------------------------------

  // Bit positions count from the least significant end of one SF or SLC tag
  // entry, or of one data word as {check, poison, data}.
  localparam int unsigned SF_TAG_LSB  = CLUSTER_W + 1 + NUM_CLUSTERS;
  localparam int unsigned SLC_TAG_LSB = 2;

  logic dirty_scratch;

  function automatic logic flip_sf_bit(line_addr_t addr, int position);
    presence_t listed;
    sf_entry_t entry;
    int        way;
    way = sf_way(addr, listed);
    if (way < 0) return 1'b0;
    entry = sf_entry(sf_set_of(addr), way);
    entry[position] = !entry[position];
    sf_entry_write(sf_set_of(addr), way, entry);
    return 1'b1;
  endfunction

  function automatic logic flip_slc_tag_bit(line_addr_t addr, int position);
    slc_entry_t entry;
    int         way;
    way = slc_way(addr, dirty_scratch);
    if (way < 0) return 1'b0;
    entry = slc_entry(slc_set_of(addr), way);
    entry[position] = !entry[position];
    slc_entry_write(slc_set_of(addr), way, entry);
    return 1'b1;
  endfunction

  function automatic logic flip_data_bit(line_addr_t addr, int word, int position);
    data_word_t value;
    int         way;
    way = slc_way(addr, dirty_scratch);
    if (way < 0) return 1'b0;
    value = data_word(slc_set_of(addr), way, word);
    value[position] = !value[position];
    data_word_write(slc_set_of(addr), way, word, value);
    return 1'b1;
  endfunction

endmodule
