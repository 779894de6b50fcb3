// =============================================================================
// th_ref_pkg.sv : transaction-level reference model of line images
// =============================================================================

package th_ref_pkg;
  import th_pkg::*;

  // ---------------------------------------------------------------------------
  // Types and node map
  // ---------------------------------------------------------------------------

  typedef logic [LINE_BITS-1:0] line_t;

  typedef enum logic [2:0] {
    CS_I  = 3'd0,
    CS_UC = 3'd1,
    CS_UD = 3'd2,
    CS_SC = 3'd3,
    CS_SD = 3'd4
  } cstate_e;

  localparam int unsigned NUM_NODES = 128;
  localparam int unsigned NUM_SUBS = NUM_DDR + NUM_PMEM;
  localparam int unsigned DEVICE_NODE = 40;

  // Test commands given to a cluster model
  typedef enum logic [3:0] {
    CMD_READ_SHARED       = 4'd0,
    CMD_READ_UNIQUE       = 4'd1,
    CMD_WRITE_UNIQUE_FULL = 4'd2,
    CMD_WRITE_BACK_FULL   = 4'd3,
    CMD_STORE             = 4'd4,
    CMD_EVICT             = 4'd5,
    CMD_DELAY             = 4'd6,
    CMD_WRITE_EVICT_FULL  = 4'd7,
    CMD_REQUEST           = 4'd8
  } cmd_kind_e;

  // Write data of a raw request: sent at its DBID, held for the test, or
  // never sent
  typedef enum logic [1:0] {
    RAW_DATA_SEND,
    RAW_DATA_HOLD,
    RAW_DATA_DROP
  } raw_data_e;

  localparam int unsigned ATOMIC_OPERAND_BYTES = 32;

  // The fields after delay are read only by CMD_REQUEST. The line address is
  // addr, and the byte address of the request is {addr, offset}. A write
  // with no_byte_enabled set sends its data flit with BE zero, and poison
  // marks the words of its data sent poisoned.
  typedef struct packed {
    cmd_kind_e                           kind;
    line_addr_t                          addr;
    qos_t                                qos;
    pgroup_t                             pgroup;
    logic                                exp_comp_ack;
    int                                  delay;
    req_opcode_e                         opcode;
    logic [LINE_OFFSET_W-1:0]            offset;
    req_size_e                           size;
    line_be_t                            byte_enable;
    logic                                data_given;
    line_t                               data;
    logic                                cancel_data;
    logic [1:0]                          order;
    logic                                excl;
    lpid_t                               lpid;
    logic                                stash_nid_valid;
    node_id_t                            stash_nid;
    atomic_op_e                          atomic_op;
    logic [8*ATOMIC_OPERAND_BYTES-1:0]   atomic_operand;
    logic                                no_byte_enabled;
    line_poison_t                        poison;
  } cmd_t;

  // Field use of cmd_t for CMD_REQUEST:
  //   opcode           any request opcode of req_opcode_e
  //   offset, size     byte offset in the line and log2 byte count, for the
  //                    opcodes that allow less than a line
  //   byte_enable      write bytes of a partial write inside the window; zero
  //                    draws a random nonempty set
  //   data_given, data write data placed at its line offset; random when
  //                    data_given is 0
  //   cancel_data      send WriteDataCancel in place of the write data
  //   order            Order field; nonzero waits for DBIDRespOrd
  //   lpid             LPID; zero gives {cluster, 0}
  //   atomic_op        operation of AtomicStore and AtomicLoad, placed in
  //                    opcode bits [2:0]
  //   atomic_operand   operand bytes, little-endian, compare value in the
  //                    low half for AtomicCompare

  function automatic logic opcode_line_only(req_opcode_e op);
    return !(op inside {REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_READ_ONCE_CLEAN_INVALID,
                        REQ_READ_ONCE_MAKE_INVALID, REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_PTL,
                        REQ_WRITE_NO_SNP_PTL_CLEAN_SH, REQ_WRITE_NO_SNP_PTL_CLEAN_INV,
                        REQ_WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP, REQ_WRITE_UNIQUE_PTL_CLEAN_SH,
                        REQ_WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP}) && !is_atomic(op);
  endfunction

  // Requests that the specification requires to set ExpCompAck
  function automatic logic opcode_needs_comp_ack(req_opcode_e op);
    return op inside {REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_SHARED, REQ_READ_UNIQUE,
                      REQ_READ_PREFER_UNIQUE, REQ_MAKE_READ_UNIQUE, REQ_CLEAN_UNIQUE,
                      REQ_MAKE_UNIQUE, REQ_WRITE_EVICT_OR_EVICT};
  endfunction

  // Requests that send write data after their DBID. The zero writes and
  // WriteEvictOrEvict never do, so the error responder answers them with Comp.
  function automatic logic carries_write_data(req_opcode_e op);
    return op inside {REQ_WRITE_NO_SNP_PTL, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_UNIQUE_PTL,
                      REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_FULL_STASH,
                      [REQ_WRITE_BACK_PTL : REQ_WRITE_EVICT_FULL],
                      [REQ_WRITE_NO_SNP_FULL_CLEAN_SH : REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP]} ||
        is_atomic(op);
  endfunction

  // A generic request command with the usual field values: a whole line,
  // ExpCompAck where it is required, random byte enables and data.
  function automatic cmd_t request_command(req_opcode_e opcode, line_addr_t addr);
    /*verilator no_inline_task*/
    cmd_t cmd;
    cmd              = '0;
    cmd.kind         = CMD_REQUEST;
    cmd.addr         = addr;
    cmd.opcode       = opcode;
    cmd.size         = SIZE_64;
    cmd.exp_comp_ack = opcode_needs_comp_ack(opcode);
    return cmd;
  endfunction

  // Byte enables of the window set by offset and size
  function automatic line_be_t request_window_be(logic [LINE_OFFSET_W-1:0] offset, req_size_e size);
    line_be_t be;
    int       bytes;
    int       base;
    bytes = 1 << int'(size);
    base  = int'(offset) & ~(bytes - 1);
    be    = '0;
    for (int b = 0; b < bytes; b++) be[base+b] = 1'b1;
    return be;
  endfunction

  function automatic line_t merge_bytes(line_t old_data, line_t new_data, line_be_t be);
    line_t value;
    value = old_data;
    for (int b = 0; b < int'(LINE_BYTES); b++) if (be[b]) value[8*b+:8] = new_data[8*b+:8];
    return value;
  endfunction

  // A word is poisoned when any of its valid bytes is, so a write keeps the
  // old poison of a word unless it writes all eight bytes of it.
  function automatic line_poison_t merge_poison(line_poison_t old_poison, line_poison_t new_poison,
                                                line_be_t be);
    line_poison_t value;
    for (int w = 0; w < int'(WORDS_PER_LINE); w++)
    case (be[8*w+:8])
      8'h00:   value[w] = old_poison[w];
      8'hFF:   value[w] = new_poison[w];
      default: value[w] = old_poison[w] | new_poison[w];
    endcase
    return value;
  endfunction

  // Data of poisoned words is undefined and is not compared.
  function automatic logic same_words(line_t a, line_t b, line_poison_t poison);
    for (int w = 0; w < int'(WORDS_PER_LINE); w++)
    if (!poison[w] && a[w*WORD_BITS+:WORD_BITS] != b[w*WORD_BITS+:WORD_BITS]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic cs_valid(cstate_e s);
    return s != CS_I;
  endfunction

  function automatic logic cs_dirty(cstate_e s);
    return s inside {CS_UD, CS_SD};
  endfunction

  function automatic logic cs_unique(cstate_e s);
    return s inside {CS_UC, CS_UD};
  endfunction

  function automatic string cs_name(cstate_e s);
    /*verilator no_inline_task*/
    case (s)
      CS_UC:   return "UC";
      CS_UD:   return "UD";
      CS_SC:   return "SC";
      CS_SD:   return "SD";
      default: return "I";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Initial memory image
  // ---------------------------------------------------------------------------

  // Every line that was never written holds a pattern derived from its
  // address, so memory needs no preload and a stale line is easy to spot.
  function automatic line_t initial_line(line_addr_t addr);
    /*verilator no_inline_task*/
    line_t        value;
    logic  [63:0] state;
    state = {22'h0, addr} ^ 64'h9E37_79B9_7F4A_7C15;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      state = state * 64'h5851_F42D_4C95_7F2D + 64'h1405_7B7E_F767_814F;
      value[w*WORD_BITS+:WORD_BITS] = state ^ (state >> 29);
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Line versions in serialization order
  // ---------------------------------------------------------------------------

  // A version is one whole-line image written by a store or a write. It may
  // become visible from t_early (its data has left the writer) and is
  // serialized no later than t_late (the slice sent its completion). A
  // version whose t_late is still unknown is pending. Poisoned words must be
  // read back with their poison bit set. Their data is compared only when
  // data_kept is set, because a poisoned fill still holds a known line.
  typedef struct {
    line_addr_t   addr;
    line_t        data;
    line_poison_t poison;
    logic         data_kept;
    longint       t_early;
    longint       t_late;
    int           writer;
    line_be_t     be;
  } version_t;

  version_t versions[$];
  int line_order[line_addr_t][$];
  int line_pending[line_addr_t][$];

  // The version held by the slice and memory, which differs from the latest
  // one while a cluster holds the line dirty. Dirty snoop data whose fate is
  // not yet known waits in home_candidate until the requester completes.
  int home_version[line_addr_t];
  int home_candidate[line_addr_t];
  bit dirty_dropped[line_addr_t];

  int reads_checked = 0;
  int poisoned_reads_checked = 0;
  int writes_ordered = 0;
  int stores_applied = 0;
  int model_errors = 0;
  string last_error = "";

  // A checker self-test counts failed checks, so that it can assert on them.
  // Every other test stops at the first one.
  bit checks_counted = 1'b0;

  function automatic void model_fail(string msg);
    model_errors++;
    if (last_error == "") last_error = msg;
    $display("ERROR model: %s", msg);
  endfunction

  function automatic int new_version(line_addr_t addr, line_t data, longint t_early, longint t_late,
                                     int writer);
    version_t v;
    v.addr      = addr;
    v.data      = data;
    v.poison    = '0;
    v.data_kept = 1'b0;
    v.t_early   = t_early;
    v.t_late    = t_late;
    v.writer    = writer;
    v.be        = '1;
    versions.push_back(v);
    return versions.size() - 1;
  endfunction

  function automatic void touch_line(line_addr_t addr);
    if (!line_order.exists(addr)) begin
      line_order[addr].push_back(new_version(addr, initial_line(addr), 0, 0, -1));
      home_version[addr] = line_order[addr][0];
    end
  endfunction

  function automatic int current_version(line_addr_t addr);
    touch_line(addr);
    return line_order[addr][line_order[addr].size()-1];
  endfunction

  function automatic line_t current_data(line_addr_t addr);
    return versions[current_version(addr)].data;
  endfunction

  function automatic line_poison_t current_poison(line_addr_t addr);
    return versions[current_version(addr)].poison;
  endfunction

  // A copy matches the latest version in every word that is not poisoned.
  function automatic logic latest_matches(line_addr_t addr, line_t data);
    return same_words(data, current_data(addr), current_poison(addr));
  endfunction

  function automatic logic line_touched(line_addr_t addr);
    return line_order.exists(addr);
  endfunction

  // A store by a cluster that holds the line unique is serialized at once.
  function automatic void apply_store(line_addr_t addr, int cluster, line_t data, longint now,
                                     line_poison_t poison = '0);
    int id;
    touch_line(addr);
    id = new_version(addr, data, now, now, cluster);
    versions[id].poison = poison;
    line_order[addr].push_back(id);
    stores_applied++;
  endfunction

  // An immediate write becomes a pending version when its data is sent.
  function automatic int begin_write(line_addr_t addr, int cluster, line_t data, longint now,
                                     line_poison_t poison = '0);
    int id;
    touch_line(addr);
    id = new_version(addr, data, now, -1, cluster);
    versions[id].poison = poison;
    line_pending[addr].push_back(id);
    return id;
  endfunction

  // A partial write keeps only its enabled bytes. Its line image is formed
  // when it is ordered, over the version before it.
  function automatic int begin_partial_write(line_addr_t addr, int cluster, line_t data,
                                             line_be_t be, longint now,
                                             line_poison_t poison = '0);
    int id;
    id = begin_write(addr, cluster, data, now, poison);
    versions[id].be = be;
    return id;
  endfunction

  function automatic line_t pending_image(int id);
    if (versions[id].be == '1) return versions[id].data;
    return merge_bytes(current_data(versions[id].addr), versions[id].data, versions[id].be);
  endfunction

  function automatic line_poison_t pending_poison(int id);
    return merge_poison(current_poison(versions[id].addr), versions[id].poison, versions[id].be);
  endfunction

  // The slice's completion of a write fixes its place in the order.
  function automatic void order_write(int id, longint now);
    line_addr_t addr;
    int         last;
    addr = versions[id].addr;
    foreach (line_pending[addr][i])
    if (line_pending[addr][i] == id) begin
      line_pending[addr].delete(i);
      break;
    end
    last = current_version(addr);
    if (versions[last].t_late > now)
      model_fail($sformatf(
                 "write to %h ordered at %0d before a version ordered at %0d",
                 addr,
                 now,
                 versions[last].t_late
                 ));
    if (versions[id].be != '1) begin
      versions[id].data   = merge_bytes(versions[last].data, versions[id].data, versions[id].be);
      versions[id].poison = merge_poison(versions[last].poison, versions[id].poison,
                                         versions[id].be);
      versions[id].be     = '1;
    end
    versions[id].t_late = now;
    line_order[addr].push_back(id);
    home_version[addr] = id;
    writes_ordered++;
  endfunction

  // A cancelled write never becomes visible.
  function automatic void drop_write(int id);
    /*verilator no_inline_task*/
    line_addr_t addr;
    addr = versions[id].addr;
    foreach (line_pending[addr][i])
    if (line_pending[addr][i] == id) begin
      line_pending[addr].delete(i);
      break;
    end
  endfunction

  // Read data must equal a version that was the latest at some cycle between
  // the request leaving the cluster and the data arriving, or a pending write
  // whose data had been sent by then, with the same poison bits and the same
  // data in every word that is not poisoned. The matching version id is
  // returned.
  function automatic int check_read(line_addr_t addr, int cluster, line_t data, longint t_req,
                                    longint t_data, line_poison_t poison = '0);
    int order_count;
    touch_line(addr);
    reads_checked++;
    order_count = line_order[addr].size();
    for (int k = order_count - 1; k >= 0; k--) begin
      int     id;
      longint next_late;
      id = line_order[addr][k];
      next_late = (k == order_count - 1) ? t_data + 1 : versions[line_order[addr][k+1]].t_late;
      if (next_late <= t_req) break;
      if (versions[id].poison == poison &&
          same_words(versions[id].data, data, versions[id].data_kept ? '0 : poison) &&
          versions[id].t_early <= t_data) begin
        if (poison != '0) poisoned_reads_checked++;
        return id;
      end
    end
    if (line_pending.exists(addr))
      foreach (line_pending[addr][i]) begin
        int id;
        id = line_pending[addr][i];
        if (pending_poison(id) == poison && same_words(pending_image(id), data, poison) &&
            versions[id].t_early <= t_data) begin
          if (poison != '0) poisoned_reads_checked++;
          return id;
        end
      end
    // name the nearest versions, to tell a stale read from a wrong merge
    for (int k = order_count - 1; k >= 0 && k >= order_count - 4; k--) begin
      int id;
      int differ;
      id     = line_order[addr][k];
      differ = 0;
      for (int b = 0; b < int'(LINE_BYTES); b++)
      differ += int'(versions[id].data[8*b+:8] != data[8*b+:8]);
      $display("model: line %h version %0d by %0d ordered at %0d differs in %0d bytes, poison %b",
               addr, id, versions[id].writer, versions[id].t_late, differ, versions[id].poison);
    end
    model_fail($sformatf(
               "cluster %0d read %h (request %0d, data %0d, poison %b): data matches no version in its window, latest %h",
               cluster,
               addr,
               t_req,
               t_data,
               poison,
               current_data(
                   addr
               )
               ));
    return -1;
  endfunction

  // A cached copy used for a local hit must hold the latest ordered version.
  function automatic void check_local(line_addr_t addr, int cluster, line_t data);
    if (!latest_matches(addr, data))
      model_fail($sformatf(
                 "cluster %0d holds %h with data that is not the latest version", cluster, addr));
  endfunction

  // ---------------------------------------------------------------------------
  // Uncorrectable faults
  // ---------------------------------------------------------------------------

  // From now on the slice's copy of the line returns the words in mask
  // poisoned, and so does memory once the copy is written down.
  function automatic void poison_words(line_addr_t addr, line_poison_t mask, longint now);
    int id;
    touch_line(addr);
    id = new_version(addr, current_data(addr), now, now, -1);
    versions[id].poison = current_poison(addr) | mask;
    line_order[addr].push_back(id);
    home_version[addr] = id;
  endfunction

  // An allocating fill answered with an error fills its SLC way with the
  // memory line and every poison bit set. Later hits return that line, data
  // included, since the way holds exactly what the fill wrote.
  function automatic void errored_fill(line_addr_t addr, longint now);
    int id;
    touch_line(addr);
    id = new_version(addr, versions[home_version[addr]].data, now, now, -1);
    versions[id].poison    = '1;
    versions[id].data_kept = 1'b1;
    line_order[addr].push_back(id);
    home_version[addr] = id;
  endfunction

  // SECDED over {check, poison, data} of an SLC or write-back pool word
  // corrects one flipped bit and poisons the word on two.
  function automatic void secded_word_flipped(line_addr_t addr, int word, int flips, longint now);
    if (flips >= 2) poison_words(addr, line_poison_t'(1) << word, now);
  endfunction

  // A line buffer byte that fails its parity check poisons its word.
  function automatic void parity_word_flipped(line_addr_t addr, int word, longint now);
    poison_words(addr, line_poison_t'(1) << word, now);
  endfunction

  // Rebase after a reset in mid-traffic: in-flight writes are lost, so the
  // new base is what memory holds.
  function automatic void rebase(line_addr_t addr, line_t data, longint now);
    line_order[addr].delete();
    line_pending.delete(addr);
    line_order[addr].push_back(new_version(addr, data, now, now, -1));
    home_version[addr] = line_order[addr][0];
    home_candidate.delete(addr);
    dirty_dropped.delete(addr);
  endfunction

  // ---------------------------------------------------------------------------
  // Home copy and discarded dirty data
  // ---------------------------------------------------------------------------

  // Dirty data that reached the slice to be written (copy-back data, or a
  // snoop answer that keeps a clean copy)
  function automatic void home_takes_latest(line_addr_t addr);
    home_version[addr] = current_version(addr);
  endfunction

  // Dirty data passed with the snoopee going to I. It is written by the slice
  // unless the requester receives it with a UD grant.
  function automatic void home_may_take_latest(line_addr_t addr);
    home_candidate[addr] = current_version(addr);
  endfunction

  // A requester completed on the line. dirty_grant is set when it received
  // the line as UD from the slice, which keeps the dirty data in a cluster.
  // A write ordered since the snoop (a WriteUniquePtl merged over the
  // snooped data) is already newer, so the candidate never replaces it.
  function automatic void requester_done(line_addr_t addr, logic dirty_grant);
    if (!home_candidate.exists(addr)) return;
    if (!dirty_grant && ordered_after(addr, home_candidate[addr], home_version[addr]))
      home_version[addr] = home_candidate[addr];
    home_candidate.delete(addr);
  endfunction

  // Whether version a comes after version b in the order of their line.
  // Order times never decrease along a line, so only a tie needs the list.
  function automatic logic ordered_after(line_addr_t addr, int a, int b);
    if (versions[a].t_late != versions[b].t_late) return versions[a].t_late > versions[b].t_late;
    for (int k = line_order[addr].size() - 1; k >= 0; k--) begin
      if (line_order[addr][k] == a) return a != b;
      if (line_order[addr][k] == b) return 1'b0;
    end
    return 1'b0;
  endfunction

  function automatic void note_dirty_dropped(line_addr_t addr);
    dirty_dropped[addr] = 1'b1;
  endfunction

  // MakeUnique writes the whole line, so what its snoops dropped is moot.
  function automatic void clear_dirty_dropped(line_addr_t addr);
    dirty_dropped.delete(addr);
  endfunction

  // MakeInvalid completed: dirty data dropped by the snoops is gone, and the
  // line again holds what the slice and memory hold.
  function automatic void apply_make_invalid(line_addr_t addr, longint now);
    int id;
    touch_line(addr);
    requester_done(addr, 1'b0);
    if (!dirty_dropped.exists(addr)) return;
    dirty_dropped.delete(addr);
    id = new_version(addr, versions[home_version[addr]].data, now, now, -1);
    versions[id].poison = versions[home_version[addr]].poison;
    line_order[addr].push_back(id);
  endfunction

  function automatic int pending_writes();
    int count = 0;
    foreach (line_pending[addr]) count += line_pending[addr].size();
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // DWT completions seen at the subordinate
  // ---------------------------------------------------------------------------

  // Cycle at which a subordinate sent its Comp for a DWT write, keyed by the
  // requester and its TxnID, so that the requester can check that the
  // slice's Comp came later.
  longint dwt_comp_cycle[int];

  function automatic int dwt_key(int cluster, int txn_id);
    return cluster * 256 + txn_id;
  endfunction

  // ---------------------------------------------------------------------------
  // Cluster state mirror and single writer, multiple readers
  // ---------------------------------------------------------------------------

  cstate_e cluster_state[line_addr_t][NUM_CLUSTERS];

  // Loops over clusters use a variable bound, so Verilator keeps them rolled
  // at every inlined call.
  int cluster_count = NUM_CLUSTERS;
  int swmr_errors = 0;
  string swmr_message = "";

  function automatic cstate_e state_of(line_addr_t addr, int cluster);
    if (!cluster_state.exists(addr)) return CS_I;
    return cluster_state[addr][cluster];
  endfunction

  function automatic presence_t holders(line_addr_t addr);
    presence_t mask = '0;
    if (cluster_state.exists(addr))
      for (int c = 0; c < cluster_count; c++) mask[c] = cs_valid(cluster_state[addr][c]);
    return mask;
  endfunction

  function automatic void set_state(line_addr_t addr, int cluster, cstate_e state);
    int valid_count = 0;
    int unique_count = 0;
    int dirty_count = 0;
    if (!cluster_state.exists(addr))
      for (int c = 0; c < cluster_count; c++) cluster_state[addr][c] = CS_I;
    cluster_state[addr][cluster] = state;
    for (int c = 0; c < cluster_count; c++) begin
      valid_count += int'(cs_valid(cluster_state[addr][c]));
      unique_count += int'(cs_unique(cluster_state[addr][c]));
      dirty_count += int'(cs_dirty(cluster_state[addr][c]));
    end
    if (unique_count > 1 || (unique_count == 1 && valid_count > 1) || dirty_count > 1) begin
      swmr_errors++;
      if (swmr_message == "")
        swmr_message = $sformatf(
            "line %h: %0d copies, %0d unique, %0d dirty after cluster %0d went %s",
            addr,
            valid_count,
            unique_count,
            dirty_count,
            cluster,
            cs_name(
                state
            )
        );
    end
  endfunction

  function automatic void reset_states();
    cluster_state.delete();
  endfunction

endpackage
