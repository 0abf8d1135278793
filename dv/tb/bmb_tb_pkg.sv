// Class-based testbench of bmb_top
package bmb_tb_pkg;
  import bmb_pkg::*;

  typedef bit [AXI_ADDR_W-6:0] beat_t;
  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;
  typedef logic [AXI_DATA_W-1:0] data_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;

  typedef struct packed {
    axi_addr_t base;
    axi_addr_t limit;
  } range_t;

  typedef int owners_t[AXI_STRB_W];

  typedef struct packed {
    axi_addr_t kv_base;
    axi_addr_t scale_base;
    longint unsigned pages;
    int unsigned dim;
  } int4_pool_t;

  // Events the monitor saw this cycle, sampled by the cover points in tb_top
  typedef struct packed {
    bit all_ids_busy;
    bit r_out_of_order;
    bit r_interleaved;
    bit r_taken_at_full_load;
    bit lse_empty_row;
    bit append_new_page;
    bit read_after_append;
    bit one_page_back_to_back;
    bit reset_in_traffic;
    bit abort_reads_in_flight;
    bit cancelled_slot;
    bit withdrawn_append;
    bit desc_queue_full;
    bit fp8_nan_byte;
    bit fp8_subnormal_byte;
    bit [15:1] fp8_k_exp;
    bit [15:1] fp8_v_exp;
    bit fp8_v_after_next_k;
    bit fp8_append_tie;
    bit int4_g0;
    bit int4_g15;
    bit int4_minus8;
    bit [1:0] int4_d64_group;
    bit [3:0] int4_d128_group;
    bit sparse_c0_tile;
    bit sparse_c_below_top_k;
    bit sparse_tie_at_boundary;
    bit sparse_saturated_key;
    bit sparse_s_hoisted;
    bit sparse_a_aborted;
  } cover_events_t;

  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam int MAX_READS_OUTSTANDING = NUM_RD_IDS;

  // Cycles from an append's B to a read of its page that still counts as having waited for it
  localparam int APPEND_READ_WINDOW = 32;

  // Abort latency: requests that may still be waiting when an abort reaches the request paths
  localparam int ABORT_REACH_CYCLES = 8;
  localparam int READ_ADDRESS_QUEUE = 2;
  localparam int READ_REQUESTERS = 2;
  localparam int WRITE_BUFFER_BEATS = 64;

  // Descriptors the engine may hold from their fetch to the B of their record
  localparam int DESC_QUEUE_DEPTH = 16;

  // Register offsets
  localparam logic [11:0] REG_VERSION = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_RING_BASE_LO = 12'h010;
  localparam logic [11:0] REG_RING_BASE_HI = 12'h014;
  localparam logic [11:0] REG_RING_SIZE = 12'h018;
  localparam logic [11:0] REG_RING_TAIL = 12'h01c;
  localparam logic [11:0] REG_RING_HEAD = 12'h020;
  localparam logic [11:0] REG_CPL_BASE_LO = 12'h024;
  localparam logic [11:0] REG_CPL_BASE_HI = 12'h028;
  localparam logic [11:0] REG_CPL_SIZE = 12'h02c;
  localparam logic [11:0] REG_CPL_HEAD = 12'h030;
  localparam logic [11:0] REG_CPL_TAIL = 12'h034;
  localparam logic [11:0] REG_INT_STATUS = 12'h038;
  localparam logic [11:0] REG_INT_ENABLE = 12'h03c;
  localparam logic [11:0] REG_ERR_STATUS = 12'h040;
  localparam logic [11:0] REG_ABORT_SEQ = 12'h044;
  localparam logic [11:0] REG_ABORT_CTRL = 12'h048;
  localparam logic [11:0] REG_ERR_INDEX = 12'h04c;
  localparam logic [11:0] REG_UNMAPPED = 12'h0fc;

  localparam int RESET_CHECK_STATE = 1;
  localparam int RESET_CHECK_ALL = 2;

  localparam int STATUS_IDLE = 0;
  localparam int STATUS_FETCH_STOPPED = 1;
  localparam int INT_CPL = 0;
  localparam int INT_RING_ERR = 1;
  localparam int INT_SEQ_ABORT = 2;
  localparam int ERR_VALID = 31;
  localparam int ABORT_BIT = 0;
  localparam int CLEAR_BIT = 1;
  localparam int ABORT_PRESENT = 8;
  localparam int ABORT_FULL = 9;
  localparam int ABORT_COUNT = 16;
  localparam int ABORT_SET_SIZE = 16;

  // Completion status codes and ERR_STATUS codes
  localparam int CPL_OK = 0;
  localparam int CPL_MALFORMED = 1;
  localparam int CPL_PAGE_RANGE = 2;
  localparam int CPL_READ_ERROR = 3;
  localparam int CPL_WRITE_ERROR = 4;
  localparam int CPL_ABORTED = 5;
  localparam int CPL_PAGE_ALIAS = 6;
  localparam int ERR_FETCH = 8;
  localparam int ERR_CPL = 9;
  localparam int STATUS_UNKNOWN = 255;

  function automatic bit stops_sequence(int unsigned status);
    return status inside {CPL_PAGE_RANGE, CPL_READ_ERROR, CPL_WRITE_ERROR, CPL_ABORTED, CPL_PAGE_ALIAS};
  endfunction

  // One host step from host.txt
  typedef struct {
    string trigger;
    longint unsigned value;
    string kind;
    int unsigned arg;
    bit refused;
    bit once;
    bit check;
    // what an armed reset waits for and its parameter, or "at" and the entry a grow writes
    string watch;
    longint unsigned param;
  } host_action_t;

  typedef struct {
    int unsigned code;
    int unsigned seq;
    int unsigned index;
  } error_event_t;

  typedef struct {
    int unsigned desc;
    axi_addr_t base;
    axi_addr_t limit;
    int unsigned count;
  } kv_range_t;

  typedef struct {
    int unsigned seq;
    axi_addr_t base;
    axi_addr_t limit;
  } seq_range_t;

  // Sparse tile with candidates: its summary pages, the first page of its attention phase
  // (address 0 when the case does not give it) and whether an append of the case may park that read
  typedef struct {
    int unsigned desc;
    int unsigned tile;
    int unsigned cand;
    int unsigned sum_pages;
    axi_addr_t first;
    bit parks;
  } sparse_tile_t;

  // SELECT line of reads.txt: a sparse tile's candidates, last page and selected pages in rank order
  typedef struct {
    int unsigned desc;
    int unsigned tile;
    int unsigned cand;
    int unsigned last;
    int unsigned pages[$];
  } select_line_t;

  // Block-table beats one descriptor reads from its table when it completes OK
  typedef struct {
    int unsigned desc;
    axi_addr_t base;
    axi_addr_t limit;
    int unsigned least;
    int unsigned most;
  } walk_t;

  `include "bmb_tb_report.svh"
  `include "bmb_tb_case.svh"
  `include "bmb_axi_mem.svh"
  `include "bmb_scoreboard.svh"
  `include "bmb_axi_monitor.svh"
  `include "bmb_apb_driver.svh"
  `include "bmb_host.svh"
  `include "bmb_env.svh"

endpackage
