// One generated case: cfg.txt, mem.hex, expect.hex and reads.txt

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
  int unsigned expect_status[int unsigned];

  data_t init_mem[beat_t];
  data_t expect_data[beat_t];
  strb_t expect_mask[beat_t];

  // reads.txt
  int unsigned kv_count[beat_t];
  range_t pools[$];
  range_t tables[$];

  // per descriptor, only for those expected to complete with ST_OK
  bmb_desc_writes desc_writes[int unsigned];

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
    load_reads();
    find_desc_writes();
  endfunction

  function void load_cfg();
    int fd;
    string line;
    string key;
    logic [63:0] value;
    bit [4:0] found;
    fd = open("cfg.txt");
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%s %h", key, value) != 2) continue;
      case (key)
        "RING_BASE": begin ring_base = value[AXI_ADDR_W-1:0]; found[0] = 1; end
        "RING_SIZE": begin ring_size = value[31:0]; found[1] = 1; end
        "CPL_BASE": begin cpl_base = value[AXI_ADDR_W-1:0]; found[2] = 1; end
        "CPL_SIZE": begin cpl_size = value[31:0]; found[3] = 1; end
        "NDESC": begin ndesc = value[31:0]; found[4] = 1; end
        default:
          if (key.len() > 14 && key.substr(0, 13) == "EXPECT_STATUS_")
            expect_status[key.substr(14, key.len() - 1).atoi()] = value[31:0];
      endcase
    end
    $fclose(fd);
    if (found != '1) bmb_report::fail("cfg.txt lacks one of RING_BASE, RING_SIZE, CPL_BASE, CPL_SIZE, NDESC");
    for (int unsigned i = 0; i < ndesc; i++)
      if (!expect_status.exists(i)) bmb_report::fail($sformatf("cfg.txt lacks EXPECT_STATUS_%0d", i));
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

  // Counts of overlapping KV lines add up
  function void load_reads();
    int fd;
    string line;
    string key;
    logic [63:0] addr;
    logic [63:0] bytes;
    logic [63:0] count;
    fd = open("reads.txt");
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%s", key) != 1) continue;
      case (key)
        "POOL", "BT": begin
          if ($sscanf(line, "%s %h %h", key, addr, bytes) != 3) bmb_report::fail($sformatf("reads.txt: bad line '%s'", line));
          if (key == "POOL") pools.push_back('{base: addr[AXI_ADDR_W-1:0], limit: addr[AXI_ADDR_W-1:0] + bytes[AXI_ADDR_W-1:0]});
          else tables.push_back('{base: addr[AXI_ADDR_W-1:0], limit: addr[AXI_ADDR_W-1:0] + bytes[AXI_ADDR_W-1:0]});
        end
        "KV": begin
          if ($sscanf(line, "%s %h %h %h", key, addr, bytes, count) != 4) bmb_report::fail($sformatf("reads.txt: bad line '%s'", line));
          for (logic [63:0] a = addr; a < addr + bytes; a += BEAT_BYTES) begin
            beat_t b = a[AXI_ADDR_W-1:5];
            kv_count[b] = (kv_count.exists(b) ? kv_count[b] : 0) + count[31:0];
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
    return init_mem.exists(b) ? init_mem[b] : '0;
  endfunction

  function void find_desc_writes();
    for (int unsigned k = 0; k < ndesc; k++) begin
      axi_addr_t entry = ring_base + axi_addr_t'(64 * k);
      desc_t d = desc_unpack({initial_beat(entry + 32), initial_beat(entry)});
      int unsigned dim = d.flags[DESC_FLAG_D128] ? 128 : 64;
      int unsigned rows = int'(d.group) * int'(d.q_count);
      bmb_desc_writes writes = new();
      if (expect_status[k] != ST_OK) continue;

      for (int unsigned r = 0; r < rows; r++) writes.add(d.out_ptr + axi_addr_t'(r * 2 * dim), 2 * dim);
      writes.add(d.lse_ptr, 4 * rows);
      if (rows != 0) lse_ranges.push_back('{base: d.lse_ptr, limit: d.lse_ptr + axi_addr_t'(4 * rows)});

      // appended tokens land at their slot of the page the block table names
      for (int unsigned i = 0; i < d.app_count; i++) begin
        int unsigned pos = d.ctx_len - d.app_count + i;
        axi_addr_t entry_addr = d.bt_ptr + axi_addr_t'(4 * (pos >> 4));
        data_t line = initial_beat(entry_addr);
        axi_addr_t page = axi_addr_t'(line[8*entry_addr[4:0]+:32]);
        axi_addr_t base = d.kv_base + page * axi_addr_t'(32 * dim);
        axi_addr_t scales = d.scale_base + page * 64;
        int unsigned slot = pos & 15;
        writes.add(base + axi_addr_t'(slot * dim), dim);
        writes.add(base + axi_addr_t'(16 * dim + slot * dim), dim);
        writes.add(scales + axi_addr_t'(2 * slot), 2);
        writes.add(scales + axi_addr_t'(32 + 2 * slot), 2);
        for (int unsigned n = 0; n < dim; n += BEAT_BYTES) begin
          append_page[beat_t'((base + axi_addr_t'(slot * dim + n)) >> 5)] = '{base: base, limit: base + axi_addr_t'(32 * dim)};
          append_page[beat_t'((base + axi_addr_t'(16 * dim + slot * dim + n)) >> 5)] = '{base: base, limit: base + axi_addr_t'(32 * dim)};
        end
        if (slot == 0) page_opener[beat_t'(base >> 5)] = 1;
      end

      // whole context on logical page 0
      if (d.q_count != 0 && d.ctx_len <= PAGE_TOKENS) begin
        data_t line = initial_beat(d.bt_ptr);
        axi_addr_t base = d.kv_base + axi_addr_t'(line[8*d.bt_ptr[4:0]+:32]) * axi_addr_t'(32 * dim);
        single_page[k] = '{base: base, limit: base + axi_addr_t'(32 * dim)};
      end
      desc_writes[k] = writes;
    end
  endfunction

  function bit in_lse(axi_addr_t addr);
    foreach (lse_ranges[i]) if (addr >= lse_ranges[i].base && addr < lse_ranges[i].limit) return 1;
    return 0;
  endfunction

  function bit in_pool(axi_addr_t addr);
    foreach (pools[i]) if (addr >= pools[i].base && addr < pools[i].limit) return 1;
    return 0;
  endfunction

  // Memory the case itself describes, used to tell a table overrun from a read of a neighbour
  function bit known_region(axi_addr_t addr);
    if (in_pool(addr)) return 1;
    foreach (tables[i]) if (addr >= tables[i].base && addr < tables[i].limit) return 1;
    if (addr >= ring_base && addr < ring_base + 64 * ring_size) return 1;
    if (addr >= cpl_base && addr < cpl_base + 32 * cpl_size) return 1;
    return 0;
  endfunction
endclass
