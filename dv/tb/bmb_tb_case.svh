// One generated case: cfg.txt, mem.hex, expect.hex, cond.hex, rewrite.hex, reads.txt, faults.txt and host.txt

// Bytes one descriptor writes: outputs, LSE and appended K, V and scales
class bmb_desc_writes;
  strb_t bytes[beat_t];

  function void add(axi_addr_t addr, int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      axi_addr_t a = addr + axi_addr_t'(i);
      beat_t b = a[AXI_ADDR_W-1:5];
      strb_t mask = bytes.exists(b) ? bytes[b] : '0;
      mask[a[4:0]] = 1'b1;
      bytes[b] = mask;
    end
  endfunction
endclass

class bmb_case;
  string dir;
  string name;

  axi_addr_t ring_base;
  axi_addr_t cpl_base;
  int unsigned ring_size;
  int unsigned cpl_size;
  int unsigned ndesc;
  int unsigned first_tail;
  // descriptors the host copies into a ring smaller than the case
  bit wraps;
  data_t desc_low[int unsigned];
  data_t desc_high[int unsigned];
  // bit s set when status s is allowed
  int unsigned status_set[int unsigned];
  error_event_t errors[$];
  bit error_certain;
  bit ring_fault;
  // faults, host actions or an error status somewhere, so the error registers are checked
  bit error_case;
  // registers read back after each reset, and a last pass that must complete all OK
  int unsigned reset_check;
  bit final_ok;
  // the host keeps the error record and INT_STATUS over a ring restart and checks them after it
  bit keep_errors;

  data_t init_mem[beat_t];
  // block-table beats as they stand once the host has grown its tables
  data_t grown_mem[beat_t];
  data_t expect_data[beat_t];
  strb_t expect_mask[beat_t];

  // bytes exact only when their descriptor completes OK, and bytes that may take any value
  data_t cond_data[beat_t];
  strb_t cond_mask[beat_t];
  owners_t cond_owner[beat_t];
  strb_t may_mask[beat_t];
  // earlier value of exact bytes that a later descriptor writes again
  data_t prior_data[beat_t];
  strb_t prior_mask[beat_t];

  // appended bytes of each descriptor that may be aborted, restored by the host before a CLEAR
  data_t rewrite_data[int unsigned][beat_t];
  strb_t rewrite_mask[int unsigned][beat_t];

  // reads.txt: KV beats with the most reads any outcome allows, and the reads of each descriptor
  int unsigned kv_max[beat_t];
  kv_range_t kv_ranges[$];
  range_t pools[$];
  range_t tables[$];
  range_t forbidden[$];
  seq_range_t seq_pages[$];
  int unsigned page_bytes[axi_addr_t];
  int unsigned page_owner[axi_addr_t];
  seq_range_t app_sources[$];
  // query rows and append sources of malformed descriptors, by descriptor
  seq_range_t unread[$];
  walk_t walks[$];
  axi_addr_t walk_tables[axi_addr_t];

  // faults.txt: beat -> (response, count), count 0 for every access
  logic [1:0] read_fault_resp[beat_t];
  int unsigned read_fault_count[beat_t];
  logic [1:0] write_fault_resp[beat_t];
  int unsigned write_fault_count[beat_t];

  host_action_t actions[$];

  // filled in by the host as records arrive, STATUS_UNKNOWN until then
  int unsigned final_status[int unsigned];
  int unsigned desc_seq[int unsigned];
  bit desc_malformed[int unsigned];

  // per descriptor that may complete OK: the bytes it must write
  bmb_desc_writes desc_writes[int unsigned];
  // per descriptor: every byte it may write, and which descriptor appends each K and V row beat
  bmb_desc_writes desc_regions[int unsigned];
  int unsigned slot_owner[beat_t];
  int unsigned output_owner[beat_t];
  // the earlier descriptor of an output beat that two descriptors write
  int unsigned output_earlier[beat_t];

  // Owners by beat: the sequence a read or write belongs to, the descriptor of a Q row or append
  // source beat, and the last descriptor in ring order that may read a beat
  int unsigned read_seq[beat_t];
  int unsigned read_desc[beat_t];
  int unsigned read_last_desc[beat_t];
  int unsigned write_seq[beat_t];
  // The one descriptor that reads or writes a beat, -1 when several do
  int read_sole[beat_t];
  int write_sole[beat_t];
  int unsigned desc_dim[int unsigned];
  int unsigned desc_ctx[int unsigned];
  bit desc_fp8[int unsigned];
  bit desc_int4[int unsigned];
  // KV beats that FP8, INT4 and INT8 descriptors read
  bit fp8_read[beat_t];
  bit int4_read[beat_t];
  bit int8_read[beat_t];
  // INT4 pools, and the side-entry beats that hold appended sub-scales, 1 for a V block
  int4_pool_t int4_pools[$];
  bit subscale_beat[beat_t];

  // Sparse selection: beats of summary pages with the sequence that reads them, the base of every
  // summary page and of summary page 0 by sequence, and per sequence its tiles with candidates in
  // program order. Pages that an append of the case writes may hold a read back in the engine.
  select_line_t selections[$];
  // KEYS lines: tiles with a tie at the selection boundary and with a saturated key, by descriptor
  bit keys_tie[int unsigned];
  bit keys_saturated[int unsigned];
  bit sum_beat[beat_t];
  int unsigned sum_seq[beat_t];
  int unsigned sum_page_seq[axi_addr_t];
  int unsigned sum_first_seq[axi_addr_t];
  sparse_tile_t sparse_tiles[int unsigned][$];
  bit appended_page[axi_addr_t];
  // sequences with a descriptor that may not complete OK, and with one that may stop inside the
  // engine before the ports show it (PAGE_RANGE, PAGE_ALIAS)
  bit seq_uncertain[int unsigned];
  bit seq_engine_error[int unsigned];
  // sparse tiles of each descriptor: none with candidates, fewer candidates than top_k, a tie at
  // the selection boundary, a saturated key
  bit desc_c0[int unsigned];
  bit desc_c_below[int unsigned];
  bit desc_tie[int unsigned];
  bit desc_saturated[int unsigned];

  // cover point lookups, also only for ST_OK descriptors
  range_t lse_ranges[$];
  range_t append_page[beat_t];
  bit page_opener[beat_t];
  range_t single_page[int unsigned];

  function new(string dir);
    int cut;
    this.dir = dir;
    while (this.dir.len() > 1 && this.dir[this.dir.len()-1] == "/") this.dir = this.dir.substr(0, this.dir.len() - 2);
    cut = -1;
    for (int i = 0; i < this.dir.len(); i++) if (this.dir[i] == "/") cut = i;
    name = this.dir.substr(cut + 1, this.dir.len() - 1);
  endfunction

  function int open(string file);
    int fd;
    fd = $fopen({dir, "/", file}, "r");
    if (fd == 0) bmb_report::fail($sformatf("cannot open %s/%s", dir, file));
    return fd;
  endfunction

  function void load();
    load_cfg();
    load_mem();
    load_expect();
    load_cond();
    load_rewrite();
    load_reads();
    load_faults();
    load_host();
    grow_tables();
    find_desc_writes();
    find_sparse_tiles();
    find_read_owners();
  endfunction

  function bit status_allowed(int unsigned index, int unsigned status);
    return status < 32 && status_set[index][status];
  endfunction

  function bit may_be_ok(int unsigned index);
    return status_allowed(index, CPL_OK);
  endfunction

  function void load_cfg();
    int fd;
    string line;
    string key;
    logic [63:0] value;
    bit [4:0] found;
    logic [31:0] code;
    logic [31:0] seq;
    logic [31:0] index;
    first_tail = 0;
    error_certain = 0;
    ring_fault = 0;
    error_case = 0;
    reset_check = 0;
    final_ok = 0;
    keep_errors = 0;
    fd = open("cfg.txt");
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%s", key) == 1 && key == "DESC") begin
        data_t low;
        data_t high;
        if ($sscanf(line, "%s %h %h %h", key, index, low, high) != 4) bmb_report::fail($sformatf("cfg.txt: bad line '%s'", line));
        desc_low[index] = low;
        desc_high[index] = high;
        continue;
      end
      if ($sscanf(line, "%s", key) == 1 && key == "ERROR") begin
        if ($sscanf(line, "%s %h %h %h", key, code, seq, index) != 4) bmb_report::fail($sformatf("cfg.txt: bad line '%s'", line));
        errors.push_back('{code: code, seq: seq, index: index});
        continue;
      end
      if ($sscanf(line, "%s %h", key, value) != 2) continue;
      case (key)
        "RING_BASE": begin ring_base = value[AXI_ADDR_W-1:0]; found[0] = 1; end
        "RING_SIZE": begin ring_size = value[31:0]; found[1] = 1; end
        "CPL_BASE": begin cpl_base = value[AXI_ADDR_W-1:0]; found[2] = 1; end
        "CPL_SIZE": begin cpl_size = value[31:0]; found[3] = 1; end
        "NDESC": begin ndesc = value[31:0]; found[4] = 1; end
        "FIRST_TAIL": first_tail = value[31:0];
        "ERROR_CERTAIN": error_certain = value[0];
        "RING_FAULT": ring_fault = value[0];
        "ERROR_CASE": error_case = value[0];
        "RESET_CHECK": reset_check = value[31:0];
        "FINAL_OK": final_ok = value[0];
        "KEEP_ERRORS": keep_errors = value[0];
        default:
          if (key.len() > 11 && key.substr(0, 10) == "STATUS_SET_")
            status_set[key.substr(11, key.len() - 1).atoi()] = value[31:0];
      endcase
    end
    $fclose(fd);
    if (found != '1) bmb_report::fail("cfg.txt lacks one of RING_BASE, RING_SIZE, CPL_BASE, CPL_SIZE, NDESC");
    wraps = ring_size <= ndesc;
    if (wraps && desc_low.size() != ndesc) bmb_report::fail($sformatf("cfg.txt holds %0d of %0d descriptors", desc_low.size(), ndesc));
    for (int unsigned i = 0; i < ndesc; i++) begin
      if (!status_set.exists(i) || status_set[i] == 0) bmb_report::fail($sformatf("cfg.txt lacks STATUS_SET_%0d", i));
      final_status[i] = STATUS_UNKNOWN;
    end
  endfunction

  function void load_mem();
    int fd;
    string line;
    axi_addr_t addr;
    data_t data;
    fd = open("mem.hex");
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%h %h", addr, data) != 2) continue;
      init_mem[addr[AXI_ADDR_W-1:5]] = data;
    end
    $fclose(fd);
  endfunction

  function void load_expect();
    int fd;
    string line;
    axi_addr_t addr;
    data_t data;
    strb_t mask;
    fd = open("expect.hex");
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%h %h %h", addr, data, mask) != 3) continue;
      expect_data[addr[AXI_ADDR_W-1:5]] = data;
      expect_mask[addr[AXI_ADDR_W-1:5]] = mask;
    end
    $fclose(fd);
  endfunction

  function void load_cond();
    int fd;
    string line;
    string key;
    logic [31:0] desc;
    axi_addr_t addr;
    data_t data;
    strb_t mask;
    fd = open("cond.hex");
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%s", key) != 1) continue;
      if (key == "M") begin
        if ($sscanf(line, "%s %h %h", key, addr, mask) != 3) bmb_report::fail($sformatf("cond.hex: bad line '%s'", line));
        may_mask[addr[AXI_ADDR_W-1:5]] = mask;
        continue;
      end
      if (key == "P") begin
        if ($sscanf(line, "%s %h %h %h", key, addr, data, mask) != 4) bmb_report::fail($sformatf("cond.hex: bad line '%s'", line));
        prior_data[addr[AXI_ADDR_W-1:5]] = data;
        prior_mask[addr[AXI_ADDR_W-1:5]] = mask;
        continue;
      end
      if ($sscanf(line, "%h %h %h %h", desc, addr, data, mask) != 4) bmb_report::fail($sformatf("cond.hex: bad line '%s'", line));
      begin
        beat_t b = addr[AXI_ADDR_W-1:5];
        data_t value = cond_data.exists(b) ? cond_data[b] : '0;
        strb_t have = cond_mask.exists(b) ? cond_mask[b] : '0;
        owners_t owner;
        if (cond_owner.exists(b)) owner = cond_owner[b];
        for (int i = 0; i < AXI_STRB_W; i++) begin
          if (mask[i]) begin
            value[8*i+:8] = data[8*i+:8];
            owner[i] = int'(desc);
          end
        end
        cond_data[b] = value;
        cond_mask[b] = have | mask;
        cond_owner[b] = owner;
      end
    end
    $fclose(fd);
  endfunction

  function void load_rewrite();
    int fd;
    string line;
    logic [31:0] desc;
    axi_addr_t addr;
    data_t data;
    strb_t mask;
    fd = open("rewrite.hex");
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%h %h %h %h", desc, addr, data, mask) != 4) continue;
      rewrite_data[desc][addr[AXI_ADDR_W-1:5]] = data;
      rewrite_mask[desc][addr[AXI_ADDR_W-1:5]] = mask;
    end
    $fclose(fd);
  endfunction

  function void load_faults();
    int fd;
    string line;
    string key;
    axi_addr_t addr;
    logic [31:0] resp;
    logic [31:0] count;
    fd = open("faults.txt");
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%s %h %h %h", key, addr, resp, count) != 4) continue;
      if (key == "READ") begin
        read_fault_resp[addr[AXI_ADDR_W-1:5]] = resp[1:0];
        read_fault_count[addr[AXI_ADDR_W-1:5]] = count;
      end else if (key == "WRITE") begin
        write_fault_resp[addr[AXI_ADDR_W-1:5]] = resp[1:0];
        write_fault_count[addr[AXI_ADDR_W-1:5]] = count;
      end else begin
        bmb_report::fail($sformatf("faults.txt: unknown line '%s'", line));
      end
    end
    $fclose(fd);
  endfunction

  function void load_host();
    int fd;
    string line;
    string trigger;
    string kind;
    string flags;
    string watch;
    logic [63:0] value;
    logic [31:0] arg;
    logic [63:0] param;
    int fields;
    fd = open("host.txt");
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%s %h %s %h %s", trigger, value, kind, arg, flags) != 5) continue;
      watch = "";
      param = 0;
      fields = $sscanf(line, "%s %h %s %h %s %s %h", trigger, value, kind, arg, flags, watch, param);
      if (fields == 6 || (fields == 7 && watch == "")) bmb_report::fail($sformatf("host.txt: bad line '%s'", line));
      if (fields != 7) begin
        watch = "";
        param = 0;
      end
      actions.push_back('{trigger: trigger, value: value, kind: kind, arg: arg, refused: has_flag(flags, "refused"),
                          once: has_flag(flags, "once"), check: has_flag(flags, "check"), watch: watch, param: param});
    end
    $fclose(fd);
  endfunction

  function void grow_tables();
    foreach (actions[i]) begin
      axi_addr_t addr = axi_addr_t'(actions[i].param);
      beat_t b = addr[AXI_ADDR_W-1:5];
      data_t line;
      if (actions[i].kind != "grow") continue;
      if (actions[i].watch != "at") bmb_report::fail("host.txt: grow without its address");
      line = grown_mem.exists(b) ? grown_mem[b] : initial_beat(addr);
      line[8*addr[4:0]+:32] = actions[i].arg;
      grown_mem[b] = line;
    end
  endfunction

  // Flags of a host action are a comma list, or - for none
  static function bit has_flag(string flags, string name);
    int start = 0;
    for (int i = 0; i <= flags.len(); i++) begin
      if (i == flags.len() || flags[i] == ",") begin
        if (i > start && flags.substr(start, i - 1) == name) return 1;
        start = i + 1;
      end
    end
    return 0;
  endfunction

  // Hex fields of a line after its key
  static function void hex_words(string line, ref int unsigned words[$]);
    int start = -1;
    words.delete();
    for (int i = 0; i <= line.len(); i++) begin
      bit blank = i == line.len() || line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == "\r";
      if (!blank && start < 0) start = i;
      if (blank && start >= 0) begin
        words.push_back(line.substr(start, i - 1).atohex());
        start = -1;
      end
    end
    if (words.size() != 0) void'(words.pop_front());
  endfunction

  // Counts of overlapping KV lines add up
  function void load_reads();
    int fd;
    string line;
    string key;
    logic [63:0] addr;
    logic [63:0] bytes;
    logic [63:0] count;
    logic [63:0] owner;
    fd = open("reads.txt");
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%s", key) != 1) continue;
      case (key)
        "FORBID": begin
          if ($sscanf(line, "%s %h %h", key, addr, bytes) != 3) bmb_report::fail($sformatf("reads.txt: bad line '%s'", line));
          forbidden.push_back('{base: addr[AXI_ADDR_W-1:0], limit: addr[AXI_ADDR_W-1:0] + bytes[AXI_ADDR_W-1:0]});
        end
        "PAGE", "APPSRC": begin
          if ($sscanf(line, "%s %h %h %h", key, owner, addr, bytes) != 4) bmb_report::fail($sformatf("reads.txt: bad line '%s'", line));
          if (key == "PAGE") begin
            seq_pages.push_back('{seq: owner[31:0], base: addr[AXI_ADDR_W-1:0], limit: addr[AXI_ADDR_W-1:0] + bytes[AXI_ADDR_W-1:0]});
            page_bytes[addr[AXI_ADDR_W-1:0]] = bytes[31:0];
            page_owner[addr[AXI_ADDR_W-1:0]] = owner[31:0];
          end
          else app_sources.push_back('{seq: owner[31:0], base: addr[AXI_ADDR_W-1:0], limit: addr[AXI_ADDR_W-1:0] + bytes[AXI_ADDR_W-1:0]});
        end
        "NOREAD": begin
          if ($sscanf(line, "%s %h %h %h", key, addr, bytes, owner) != 4) bmb_report::fail($sformatf("reads.txt: bad line '%s'", line));
          unread.push_back('{seq: owner[31:0], base: addr[AXI_ADDR_W-1:0], limit: addr[AXI_ADDR_W-1:0] + bytes[AXI_ADDR_W-1:0]});
        end
        "POOL", "BT": begin
          if ($sscanf(line, "%s %h %h", key, addr, bytes) != 3) bmb_report::fail($sformatf("reads.txt: bad line '%s'", line));
          if (key == "POOL") pools.push_back('{base: addr[AXI_ADDR_W-1:0], limit: addr[AXI_ADDR_W-1:0] + bytes[AXI_ADDR_W-1:0]});
          else tables.push_back('{base: addr[AXI_ADDR_W-1:0], limit: addr[AXI_ADDR_W-1:0] + bytes[AXI_ADDR_W-1:0]});
        end
        "WALK": begin
          logic [63:0] least;
          logic [63:0] most;
          if ($sscanf(line, "%s %h %h %h %h %h", key, owner, addr, bytes, least, most) != 6)
            bmb_report::fail($sformatf("reads.txt: bad line '%s'", line));
          walks.push_back('{desc: owner[31:0], base: addr[AXI_ADDR_W-1:0], limit: addr[AXI_ADDR_W-1:0] + bytes[AXI_ADDR_W-1:0],
                            least: least[31:0], most: most[31:0]});
          walk_tables[addr[AXI_ADDR_W-1:0]] = addr[AXI_ADDR_W-1:0] + bytes[AXI_ADDR_W-1:0];
        end
        "SELECT": begin
          int unsigned words[$];
          select_line_t selection;
          hex_words(line, words);
          if (words.size() < 4) bmb_report::fail($sformatf("reads.txt: bad line '%s'", line));
          selection.desc = words.pop_front();
          selection.tile = words.pop_front();
          selection.cand = words.pop_front();
          selection.last = words.pop_front();
          selection.pages = words;
          selections.push_back(selection);
        end
        "SUMPAGE": begin
          logic [63:0] scales;
          if ($sscanf(line, "%s %h %h %h %h", key, owner, addr, bytes, scales) != 5)
            bmb_report::fail($sformatf("reads.txt: bad line '%s'", line));
          mark_summary(owner[31:0], addr[AXI_ADDR_W-1:0], bytes[31:0], scales[AXI_ADDR_W-1:0]);
        end
        "KEYS": begin
          logic [63:0] tile;
          logic [63:0] tie;
          logic [63:0] saturated;
          if ($sscanf(line, "%s %h %h %h %h", key, owner, tile, tie, saturated) != 5)
            bmb_report::fail($sformatf("reads.txt: bad line '%s'", line));
          if (tie != 0) keys_tie[owner[31:0]] = 1;
          if (saturated != 0) keys_saturated[owner[31:0]] = 1;
        end
        "KV": begin
          if ($sscanf(line, "%s %h %h %h %h", key, addr, bytes, count, owner) != 5) bmb_report::fail($sformatf("reads.txt: bad line '%s'", line));
          kv_ranges.push_back('{desc: owner[31:0], base: addr[AXI_ADDR_W-1:0], limit: addr[AXI_ADDR_W-1:0] + bytes[AXI_ADDR_W-1:0], count: count[31:0]});
          for (logic [63:0] a = addr; a < addr + bytes; a += BEAT_BYTES) begin
            beat_t b = a[AXI_ADDR_W-1:5];
            kv_max[b] = (kv_max.exists(b) ? kv_max[b] : 0) + count[31:0];
          end
        end
        default: bmb_report::fail($sformatf("reads.txt: unknown line '%s'", line));
      endcase
    end
    $fclose(fd);
    if (pools.size() == 0) bmb_report::fail("reads.txt names no KV pool");
  endfunction

  function data_t initial_beat(axi_addr_t addr);
    beat_t b = addr[AXI_ADDR_W-1:5];
    if (grown_mem.exists(b)) return grown_mem[b];
    return init_mem.exists(b) ? init_mem[b] : '0;
  endfunction

  function logic [2*AXI_DATA_W-1:0] desc_raw(int unsigned k);
    axi_addr_t entry = ring_base + axi_addr_t'(64 * k);
    if (wraps) return {desc_high[k], desc_low[k]};
    return {initial_beat(entry + 32), initial_beat(entry)};
  endfunction

  function void add_output_owner(axi_addr_t addr, int unsigned k);
    beat_t b = addr[AXI_ADDR_W-1:5];
    if (output_owner.exists(b) && output_owner[b] != k) output_earlier[b] = output_owner[b];
    output_owner[b] = k;
  endfunction

  function void find_desc_writes();
    for (int unsigned k = 0; k < ndesc; k++) begin
      desc_t d = desc_unpack(desc_raw(k));
      int unsigned dim = d.flags[DESC_FLAG_D128] ? 128 : 64;
      int unsigned rows = int'(d.group) * int'(d.q_count);
      bmb_desc_writes writes = new();
      bmb_desc_writes regions = new();
      bit ok = may_be_ok(k);
      int unsigned row_bytes;
      int unsigned page_size;
      int unsigned side_bytes;
      int unsigned sub_bytes;
      axi_addr_t sum_rows[$];
      axi_addr_t sum_scales[$];
      desc_seq[k] = int'(d.seq_id);
      desc_malformed[k] = status_set[k] == (1 << CPL_MALFORMED);
      desc_dim[k] = dim;
      desc_ctx[k] = int'(d.ctx_len);
      desc_fp8[k] = d.flags[DESC_FLAG_KV_FORMAT+:KV_FORMAT_W] == KV_FORMAT_FP8;
      desc_int4[k] = d.flags[DESC_FLAG_KV_FORMAT+:KV_FORMAT_W] == KV_FORMAT_INT4;
      desc_regions[k] = regions;
      if (desc_malformed[k]) continue;

      // INT4 rows are half as long, and the side entry has room for the sub-scales
      row_bytes = desc_int4[k] ? dim / 2 : dim;
      page_size = 16 * 2 * row_bytes;
      side_bytes = desc_int4[k] ? INT4_SIDE_BYTES : 64;
      sub_bytes = dim / 64;
      if (desc_int4[k]) add_int4_pool(d, dim);

      regions.add(d.out_ptr, 2 * dim * rows);
      regions.add(d.lse_ptr, 4 * rows);
      for (int unsigned n = 0; n < 2 * dim * rows; n += BEAT_BYTES) add_read_owner(d.q_ptr + axi_addr_t'(n), k, 1);
      for (int unsigned n = 0; n < 2 * dim * rows; n += BEAT_BYTES) begin
        add_output_owner(d.out_ptr + axi_addr_t'(n), k);
        claim(write_sole, d.out_ptr + axi_addr_t'(n), k);
      end
      for (int unsigned n = 0; n < 4 * rows; n += BEAT_BYTES) begin
        add_output_owner(d.lse_ptr + axi_addr_t'(n), k);
        claim(write_sole, d.lse_ptr + axi_addr_t'(n), k);
      end
      for (int unsigned i = 0; i < d.app_count; i++) begin
        int unsigned pos = d.ctx_len - d.app_count + i;
        axi_addr_t entry_addr = d.bt_ptr + axi_addr_t'(4 * (pos >> 4));
        data_t line = initial_beat(entry_addr);
        logic [31:0] page = line[8*entry_addr[4:0]+:32];
        axi_addr_t base = d.kv_base + axi_addr_t'(page) * axi_addr_t'(page_size);
        axi_addr_t scales = d.scale_base + axi_addr_t'(page) * axi_addr_t'(side_bytes);
        int unsigned slot = pos & 15;
        if (page >= d.pool_pages) continue;
        appended_page[base] = 1;
        regions.add(base + axi_addr_t'(slot * row_bytes), row_bytes);
        regions.add(base + axi_addr_t'(16 * row_bytes + slot * row_bytes), row_bytes);
        regions.add(scales + axi_addr_t'(2 * slot), 2);
        regions.add(scales + axi_addr_t'(32 + 2 * slot), 2);
        if (desc_int4[k]) begin
          regions.add(scales + axi_addr_t'(SUBSCALE_K_OFF + slot * sub_bytes), sub_bytes);
          regions.add(scales + axi_addr_t'(SUBSCALE_V_OFF + slot * sub_bytes), sub_bytes);
          subscale_beat[beat_t'((scales + axi_addr_t'(SUBSCALE_K_OFF)) >> 5)] = 0;
          subscale_beat[beat_t'((scales + axi_addr_t'(SUBSCALE_V_OFF)) >> 5)] = 1;
        end
        for (int unsigned n = 0; n < row_bytes; n += BEAT_BYTES) begin
          slot_owner[beat_t'((base + axi_addr_t'(slot * row_bytes + n)) >> 5)] = k;
          slot_owner[beat_t'((base + axi_addr_t'(16 * row_bytes + slot * row_bytes + n)) >> 5)] = k;
          claim(write_sole, base + axi_addr_t'(slot * row_bytes + n), k);
          claim(write_sole, base + axi_addr_t'(16 * row_bytes + slot * row_bytes + n), k);
        end
      end
      summary_slots(d, sum_rows, sum_scales);
      foreach (sum_rows[i]) begin
        appended_page[sum_rows[i] & ~axi_addr_t'(page_size - 1)] = 1;
        regions.add(sum_rows[i], dim);
        regions.add(sum_scales[i], 2);
        for (int unsigned n = 0; n < dim; n += BEAT_BYTES) begin
          slot_owner[beat_t'((sum_rows[i] + axi_addr_t'(n)) >> 5)] = k;
          claim(write_sole, sum_rows[i] + axi_addr_t'(n), k);
        end
      end
      if (!ok) continue;

      foreach (sum_rows[i]) begin
        writes.add(sum_rows[i], dim);
        writes.add(sum_scales[i], 2);
      end
      for (int unsigned r = 0; r < rows; r++) writes.add(d.out_ptr + axi_addr_t'(r * 2 * dim), 2 * dim);
      writes.add(d.lse_ptr, 4 * rows);
      if (rows != 0) lse_ranges.push_back('{base: d.lse_ptr, limit: d.lse_ptr + axi_addr_t'(4 * rows)});

      // appended tokens land at their slot of the page the block table names
      for (int unsigned i = 0; i < d.app_count; i++) begin
        int unsigned pos = d.ctx_len - d.app_count + i;
        axi_addr_t entry_addr = d.bt_ptr + axi_addr_t'(4 * (pos >> 4));
        data_t line = initial_beat(entry_addr);
        axi_addr_t page = axi_addr_t'(line[8*entry_addr[4:0]+:32]);
        axi_addr_t base = d.kv_base + page * axi_addr_t'(page_size);
        axi_addr_t scales = d.scale_base + page * axi_addr_t'(side_bytes);
        int unsigned slot = pos & 15;
        writes.add(base + axi_addr_t'(slot * row_bytes), row_bytes);
        writes.add(base + axi_addr_t'(16 * row_bytes + slot * row_bytes), row_bytes);
        writes.add(scales + axi_addr_t'(2 * slot), 2);
        writes.add(scales + axi_addr_t'(32 + 2 * slot), 2);
        if (desc_int4[k]) begin
          writes.add(scales + axi_addr_t'(SUBSCALE_K_OFF + slot * sub_bytes), sub_bytes);
          writes.add(scales + axi_addr_t'(SUBSCALE_V_OFF + slot * sub_bytes), sub_bytes);
        end
        for (int unsigned n = 0; n < row_bytes; n += BEAT_BYTES) begin
          append_page[beat_t'((base + axi_addr_t'(slot * row_bytes + n)) >> 5)] = '{base: base, limit: base + axi_addr_t'(page_size)};
          append_page[beat_t'((base + axi_addr_t'(16 * row_bytes + slot * row_bytes + n)) >> 5)] = '{base: base, limit: base + axi_addr_t'(page_size)};
        end
        if (slot == 0) page_opener[beat_t'(base >> 5)] = 1;
      end

      // whole context on logical page 0
      if (d.q_count != 0 && d.ctx_len <= PAGE_TOKENS) begin
        data_t line = initial_beat(d.bt_ptr);
        axi_addr_t base = d.kv_base + axi_addr_t'(line[8*d.bt_ptr[4:0]+:32]) * axi_addr_t'(page_size);
        single_page[k] = '{base: base, limit: base + axi_addr_t'(page_size)};
      end
      desc_writes[k] = writes;
    end
  endfunction

  // Page size and side-entry size of a descriptor's pool as it reads it
  static function int unsigned desc_page_bytes(desc_t d);
    int unsigned dim = d.flags[DESC_FLAG_D128] ? 128 : 64;
    return d.flags[DESC_FLAG_KV_FORMAT+:KV_FORMAT_W] == KV_FORMAT_INT4 ? 16 * dim : 32 * dim;
  endfunction

  static function int unsigned desc_side_bytes(desc_t d);
    return d.flags[DESC_FLAG_KV_FORMAT+:KV_FORMAT_W] == KV_FORMAT_INT4 ? INT4_SIDE_BYTES : 64;
  endfunction

  function logic [31:0] table_entry(axi_addr_t table_base, int unsigned index);
    axi_addr_t addr = table_base + axi_addr_t'(4 * index);
    data_t line = initial_beat(addr);
    return line[8*addr[4:0]+:32];
  endfunction

  // Summary rows that an append completes, at slot L mod 16 of summary page L / 16, with their
  // scales. Entries out of range are left out.
  function void summary_slots(desc_t d, ref axi_addr_t rows[$], ref axi_addr_t scales[$]);
    int unsigned dim = d.flags[DESC_FLAG_D128] ? 128 : 64;
    rows.delete();
    scales.delete();
    if (!d.flags[DESC_FLAG_SUMMARY] || d.app_count == 0) return;
    for (int unsigned logical = (d.ctx_len - d.app_count) >> 4; logical < d.ctx_len >> 4; logical++) begin
      logic [31:0] page = table_entry(d.sum_bt_ptr, logical / PAGE_TOKENS);
      if (page >= d.pool_pages) continue;
      rows.push_back(d.kv_base + axi_addr_t'(page) * axi_addr_t'(desc_page_bytes(d)) + axi_addr_t'(dim * (logical % PAGE_TOKENS)));
      scales.push_back(d.scale_base + axi_addr_t'(page) * axi_addr_t'(desc_side_bytes(d)) + axi_addr_t'(2 * (logical % PAGE_TOKENS)));
    end
  endfunction

  // The 16 x D data bytes and the K-scale beat of summary page j, as SUMPAGE lines also give them
  function void mark_summary_page(desc_t d, int unsigned j);
    int unsigned dim = d.flags[DESC_FLAG_D128] ? 128 : 64;
    logic [31:0] page = table_entry(d.sum_bt_ptr, j);
    axi_addr_t base;
    axi_addr_t scales;
    if (page >= d.pool_pages) return;
    base = d.kv_base + axi_addr_t'(page) * axi_addr_t'(desc_page_bytes(d));
    scales = d.scale_base + axi_addr_t'(page) * axi_addr_t'(desc_side_bytes(d));
    mark_summary(d.seq_id, base, PAGE_TOKENS * dim, scales);
    if (j == 0) sum_first_seq[base] = d.seq_id;
  endfunction

  function void mark_summary(int unsigned seq, axi_addr_t base, int unsigned bytes, axi_addr_t scales);
    for (axi_addr_t a = base; a < base + axi_addr_t'(bytes); a += BEAT_BYTES) begin
      sum_beat[a[AXI_ADDR_W-1:5]] = 1;
      sum_seq[a[AXI_ADDR_W-1:5]] = seq;
    end
    sum_beat[scales[AXI_ADDR_W-1:5]] = 1;
    sum_seq[scales[AXI_ADDR_W-1:5]] = seq;
    sum_page_seq[base] = seq;
  endfunction

  // Candidates of every sparse tile from the descriptor fields: the tile's last page e ends the
  // local window of L pages, and the logical pages before the window are candidates
  function void find_sparse_tiles();
    for (int unsigned k = 0; k < ndesc; k++) begin
      desc_t d = desc_unpack(desc_raw(k));
      int unsigned per_tile = d.group == 0 ? 1 : MAX_ROWS / int'(d.group);
      int unsigned most_pages = 0;
      int unsigned tile = 0;
      if (desc_malformed[k]) continue;
      if (status_set[k] != (1 << CPL_OK)) seq_uncertain[desc_seq[k]] = 1;
      if (status_allowed(k, CPL_PAGE_RANGE) || status_allowed(k, CPL_PAGE_ALIAS)) seq_engine_error[desc_seq[k]] = 1;
      if (d.flags[DESC_FLAG_SUMMARY] && (d.ctx_len >> 4) > ((d.ctx_len - d.app_count) >> 4))
        for (int unsigned j = ((d.ctx_len - d.app_count) >> 4) / PAGE_TOKENS; j <= ((d.ctx_len >> 4) - 1) / PAGE_TOKENS; j++)
          mark_summary_page(d, j);
      if (d.top_k == 0) continue;

      for (int unsigned token = 0; token < d.q_count; token += per_tile) begin
        longint unsigned p0 = longint'(d.q_pos) + token;
        longint unsigned last_pos = d.flags[DESC_FLAG_CAUSAL] && p0 < d.ctx_len - 1 ? p0 : d.ctx_len - 1;
        int unsigned last_page = int'(last_pos >> 4);
        int unsigned cand = last_page + 1 > d.local_pages ? last_page + 1 - d.local_pages : 0;
        int unsigned pages = (cand + PAGE_TOKENS - 1) / PAGE_TOKENS;
        sparse_tile_t entry = '{desc: k, tile: tile, cand: cand, sum_pages: pages, first: '0, parks: 0};
        if (pages > most_pages) most_pages = pages;
        if (cand == 0) desc_c0[k] = 1;
        else if (cand < d.top_k) desc_c_below[k] = 1;
        foreach (selections[i]) begin
          logic [31:0] page;
          int unsigned want = cand < d.top_k ? cand : d.top_k;
          if (selections[i].desc != k || selections[i].tile != tile) continue;
          if (selections[i].cand != cand || selections[i].last != last_window(d, token, per_tile) || selections[i].pages.size() != want)
            bmb_report::fail($sformatf("reads.txt: tile %0d of descriptor %0d has %0d candidates, last page %0d and %0d selected, its fields give %0d, %0d and %0d",
                                       tile, k, selections[i].cand, selections[i].last, selections[i].pages.size(), cand,
                                       last_window(d, token, per_tile), want));
          if (selections[i].pages.size() == 0) continue;
          page = table_entry(d.bt_ptr, selections[i].pages[0]);
          if (page < d.pool_pages) begin
            entry.first = d.kv_base + axi_addr_t'(page) * axi_addr_t'(desc_page_bytes(d));
            entry.parks = appended_page.exists(entry.first);
          end
        end
        if (cand != 0) sparse_tiles[desc_seq[k]].push_back(entry);
        tile++;
      end
      for (int unsigned j = 0; j < most_pages; j++) mark_summary_page(d, j);
      if (keys_tie.exists(k)) desc_tie[k] = 1;
      if (keys_saturated.exists(k)) desc_saturated[k] = 1;
    end
  endfunction

  // Last page of a tile's window, as for a dense tile without a sliding window
  static function int unsigned last_window(desc_t d, int unsigned token, int unsigned per_tile);
    longint unsigned last_token = token + per_tile - 1 < d.q_count ? token + per_tile - 1 : d.q_count - 1;
    longint unsigned last_pos = longint'(d.q_pos) + last_token;
    if (!d.flags[DESC_FLAG_CAUSAL] || last_pos > d.ctx_len - 1) last_pos = d.ctx_len - 1;
    return int'(last_pos >> 4);
  endfunction

  function void add_read_owner(axi_addr_t addr, int unsigned desc, bit own);
    beat_t b = addr[AXI_ADDR_W-1:5];
    read_seq[b] = desc_seq[desc];
    if (own) read_desc[b] = desc;
    if (own) claim(read_sole, addr, desc);
    if (!read_last_desc.exists(b) || read_last_desc[b] < desc) read_last_desc[b] = desc;
  endfunction

  static function void claim(ref int owners[beat_t], input axi_addr_t addr, input int unsigned desc);
    beat_t b = addr[AXI_ADDR_W-1:5];
    if (!owners.exists(b)) owners[b] = int'(desc);
    else if (owners[b] != int'(desc)) owners[b] = -1;
  endfunction

  function int sole_owner(bit write, axi_addr_t addr);
    beat_t b = addr[AXI_ADDR_W-1:5];
    if (write) return write_sole.exists(b) ? write_sole[b] : -1;
    return read_sole.exists(b) ? read_sole[b] : -1;
  endfunction

  // Pages, scale lines and block tables belong to a sequence, Q rows and append sources to one descriptor
  function void find_read_owners();
    foreach (kv_ranges[i]) begin
      for (axi_addr_t a = kv_ranges[i].base; a < kv_ranges[i].limit; a += BEAT_BYTES) begin
        add_read_owner(a, kv_ranges[i].desc, 0);
        // summary pages hold INT8 rows whatever the format of the descriptor
        if (sum_beat.exists(a[AXI_ADDR_W-1:5])) int8_read[a[AXI_ADDR_W-1:5]] = 1;
        else if (desc_fp8[kv_ranges[i].desc]) fp8_read[a[AXI_ADDR_W-1:5]] = 1;
        else if (desc_int4[kv_ranges[i].desc]) int4_read[a[AXI_ADDR_W-1:5]] = 1;
        else int8_read[a[AXI_ADDR_W-1:5]] = 1;
      end
    end
    foreach (walks[i])
      for (axi_addr_t a = walks[i].base; a < walks[i].limit; a += BEAT_BYTES) add_read_owner(a, walks[i].desc, 0);
    foreach (app_sources[i])
      for (axi_addr_t a = app_sources[i].base; a < app_sources[i].limit; a += BEAT_BYTES) add_read_owner(a, app_sources[i].seq, 1);
    foreach (desc_regions[k]) foreach (desc_regions[k].bytes[b]) write_seq[b] = desc_seq[k];
  endfunction

  function bit in_lse(axi_addr_t addr);
    foreach (lse_ranges[i]) if (addr >= lse_ranges[i].base && addr < lse_ranges[i].limit) return 1;
    return 0;
  endfunction

  function bit in_cpl_ring(axi_addr_t addr);
    return addr >= cpl_base && addr < cpl_base + 32 * cpl_size;
  endfunction

  function bit forbidden_beat(axi_addr_t addr);
    foreach (forbidden[i]) if (addr + BEAT_BYTES > forbidden[i].base && addr < forbidden[i].limit) return 1;
    return 0;
  endfunction

  // Pages are 1, 2 or 4 KB and the pool is 4 KB aligned, so the page base is one of three candidates
  function bit page_of(axi_addr_t addr, output axi_addr_t base);
    for (int unsigned size = 4096; size >= 1024; size /= 2) begin
      base = addr & ~axi_addr_t'(size - 1);
      if (page_bytes.exists(base) && page_bytes[base] == size) return 1;
    end
    return 0;
  endfunction

  // Page that only FP8 descriptors read, with its head dimension
  function bit fp8_page_of(axi_addr_t addr, output axi_addr_t base, output int unsigned dim);
    beat_t b = addr[AXI_ADDR_W-1:5];
    dim = 0;
    if (!fp8_read.exists(b) || int8_read.exists(b) || int4_read.exists(b) || !page_of(addr, base)) return 0;
    dim = page_bytes[base] / 32;
    return 1;
  endfunction

  // INT4 pool that holds a page byte or a side-entry byte, with the page number
  function void add_int4_pool(desc_t d, int unsigned dim);
    foreach (int4_pools[i]) if (int4_pools[i].kv_base == d.kv_base && int4_pools[i].scale_base == d.scale_base) return;
    int4_pools.push_back('{kv_base: d.kv_base, scale_base: d.scale_base, pages: longint'(d.pool_pages), dim: dim});
  endfunction

  function bit int4_page_at(axi_addr_t addr, output int4_pool_t pool, output longint unsigned page);
    beat_t b = addr[AXI_ADDR_W-1:5];
    page = 0;
    if (!int4_read.exists(b) || int8_read.exists(b) || fp8_read.exists(b)) return 0;
    foreach (int4_pools[i]) begin
      pool = int4_pools[i];
      if (addr < pool.kv_base || addr >= pool.kv_base + axi_addr_t'(pool.pages * 16 * pool.dim)) continue;
      page = longint'(addr - pool.kv_base) / (16 * pool.dim);
      return 1;
    end
    return 0;
  endfunction

  function bit int4_side_at(axi_addr_t addr, output int4_pool_t pool, output longint unsigned page);
    beat_t b = addr[AXI_ADDR_W-1:5];
    page = 0;
    if (!int4_read.exists(b) || int8_read.exists(b) || fp8_read.exists(b)) return 0;
    foreach (int4_pools[i]) begin
      pool = int4_pools[i];
      if (addr < pool.scale_base || addr >= pool.scale_base + axi_addr_t'(pool.pages * INT4_SIDE_BYTES)) continue;
      page = longint'(addr - pool.scale_base) / INT4_SIDE_BYTES;
      return 1;
    end
    return 0;
  endfunction

  function int page_seq(axi_addr_t addr);
    axi_addr_t base;
    if (!page_of(addr, base)) return -1;
    return int'(page_owner[base]);
  endfunction

  function int app_source_desc(axi_addr_t addr);
    foreach (app_sources[i]) if (addr >= app_sources[i].base && addr < app_sources[i].limit) return int'(app_sources[i].seq);
    return -1;
  endfunction

  // Fewest reads of each KV beat, once the statuses are known
  function void kv_min(ref int unsigned least[beat_t]);
    least.delete();
    foreach (kv_ranges[i]) begin
      if (final_status[kv_ranges[i].desc] != CPL_OK) continue;
      for (axi_addr_t a = kv_ranges[i].base; a < kv_ranges[i].limit; a += BEAT_BYTES) begin
        beat_t b = a[AXI_ADDR_W-1:5];
        least[b] = (least.exists(b) ? least[b] : 0) + kv_ranges[i].count;
      end
    end
  endfunction

  // Table that holds a block-table beat, 0 when none does
  function bit walk_table_of(axi_addr_t addr, output axi_addr_t base);
    foreach (walk_tables[b]) begin
      if (addr >= b && addr < walk_tables[b]) begin
        base = b;
        return 1;
      end
    end
    base = '0;
    return 0;
  endfunction

  // Beats a table must see from its descriptors' final statuses. Malformed descriptors read
  // nothing, and an aborted one only gets the context bound, so it lifts the upper limit.
  function void walk_bounds(axi_addr_t base, output longint unsigned least, output longint unsigned most, output bit open);
    least = 0;
    most = 0;
    open = 0;
    foreach (walks[i]) begin
      int unsigned status;
      if (walks[i].base != base) continue;
      status = final_status.exists(walks[i].desc) ? final_status[walks[i].desc] : STATUS_UNKNOWN;
      if (status == CPL_MALFORMED) continue;
      if (status != CPL_OK) begin
        open = 1;
        continue;
      end
      least += walks[i].least;
      most += walks[i].most;
    end
  endfunction

  function bit in_pool(axi_addr_t addr);
    foreach (pools[i]) if (addr >= pools[i].base && addr < pools[i].limit) return 1;
    return 0;
  endfunction

  // Memory the case itself describes, used to tell a table overrun from a read of a neighbour
  // Block tables, the descriptor ring and the completion ring, which the engine reads or
  // writes as such even where a bad block-table entry points at the same bytes
  // Malformed descriptor whose query rows or append source hold the beat, -1 for none
  function int unread_owner(axi_addr_t addr);
    foreach (unread[i]) if (addr >= unread[i].base && addr < unread[i].limit) return int'(unread[i].seq);
    return -1;
  endfunction

  function bit host_structure(axi_addr_t addr);
    foreach (tables[i]) if (addr >= tables[i].base && addr < tables[i].limit) return 1;
    if (addr >= ring_base && addr < ring_base + 64 * ring_size) return 1;
    if (addr >= cpl_base && addr < cpl_base + 32 * cpl_size) return 1;
    return 0;
  endfunction

  function bit known_region(axi_addr_t addr);
    if (in_pool(addr)) return 1;
    foreach (tables[i]) if (addr >= tables[i].base && addr < tables[i].limit) return 1;
    if (addr >= ring_base && addr < ring_base + 64 * ring_size) return 1;
    if (addr >= cpl_base && addr < cpl_base + 32 * cpl_size) return 1;
    return 0;
  endfunction
endclass
