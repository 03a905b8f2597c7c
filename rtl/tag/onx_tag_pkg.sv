package onx_tag_pkg;

  import onx_pkg::*;

  // burst-relative byte offsets, counted from the 32-byte granule that holds the first byte
  localparam int unsigned OFFSET_W = 13;

  // reassembly ring of 256 granules of 32 bytes
  localparam int unsigned GRANULES = 256;
  localparam int unsigned GRANULE_W = 8;
  localparam int unsigned RING_W = GRANULE_W + 5;
  localparam int unsigned BURST_GRANULES_MAX = 128;
  localparam int unsigned RAM_W = HOST_DATA_W + 1;

  // clearance indexes of completions delivered before they were clear. The limit is above the
  // completions that can wait in onx_ord, so intake never stops for clearance.
  localparam int unsigned CLEAR_W = 12;
  localparam int unsigned CLEAR_LIMIT = 2 ** (CLEAR_W - 2);

  // slots usable with 5-bit tags
  localparam int unsigned SHORT_TAGS = 32;

  localparam int unsigned CRS_W = 4;
  // one bit above the limit, because a request expires only once its age exceeds the limit
  localparam int unsigned TIME_W = CPL_TIMEOUT_W + 1;

  typedef enum logic [1:0] {
    TAG_WIDTH_5  = 2'd0,
    TAG_WIDTH_8  = 2'd1,
    TAG_WIDTH_10 = 2'd2
  } tag_width_e;

  typedef enum logic [2:0] {
    RESULT_NONE    = 3'd0,
    RESULT_OK      = 3'd1,
    RESULT_SOFT    = 3'd2,
    RESULT_VENDOR  = 3'd3,
    RESULT_TIMEOUT = 3'd4,
    RESULT_KILL    = 3'd5
  } result_e;

  typedef enum logic [1:0] {
    PHASE_FREE = 2'd0,
    PHASE_BUSY = 2'd1,
    PHASE_HELD = 2'd2
  } phase_e;

  // how an r beat is answered
  typedef enum logic [1:0] {
    BEAT_DATA   = 2'd0,
    BEAT_HARD   = 2'd1,
    BEAT_SOFT   = 2'd2,
    BEAT_VENDOR = 2'd3
  } beat_class_e;

  // released bytes of one request, as burst-relative end offsets
  typedef struct packed {
    logic [OFFSET_W-1:0] released;
    logic [OFFSET_W-1:0] written;
    logic [CLEAR_W-1:0]  index;
    logic                waiting;
  } release_t;

  // static request facts kept per slot for the completion side
  typedef struct packed {
    req_kind_e               kind;
    logic [GRANULE_W-1:0]    ring_base;
    logic [OFFSET_W-1:0]     start;
    logic [BYTE_COUNT_W-1:0] total;
    logic [6:0]              lower_addr;
    logic                    vendor_id;
    logic                    cfg_type1;
    logic [3:0]              first_be;
    cfg_dw2_t                cfg_target;
    logic [DW_W-1:0]         wdata;
  } slot_info_t;

  // one axi read burst in the response order
  typedef struct packed {
    logic                  dead;
    req_kind_e             kind;
    logic [S_AXI_ID_W-1:0] axi_id;
    logic [7:0]            axi_len;
    logic [2:0]            axi_size;
    logic [OFFSET_W-1:0]   first_end;
    logic [GRANULE_W-1:0]  ring_base;
    logic [GRANULE_W:0]    granules;
  } burst_t;

  // one read request of a burst
  typedef struct packed {
    logic                dead;
    logic                last;
    logic [OFFSET_W-1:0] limit;
  } read_entry_t;

  // one configuration write
  typedef struct packed {
    logic                  dead;
    logic [S_AXI_ID_W-1:0] axi_id;
  } write_entry_t;

  // a configuration request to reissue after a retry status
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             cfg_write;
    logic             cfg_type1;
    logic [3:0]       first_be;
    cfg_dw2_t         target;
    logic [DW_W-1:0]  wdata;
  } retry_t;

  // completion header facts decoded on entry
  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [2:0]              status;
    logic                    has_data;
    logic                    poisoned;
    logic                    waits;
    logic [CLEAR_W-1:0]      index;
    logic                    requester_ok;
    logic [LEN_W-1:0]        length;
    logic [BYTE_COUNT_W-1:0] byte_count;
    logic [6:0]              lower_addr;
    logic [BYTE_COUNT_W-1:0] bytes;
    logic                    final_by_length;
    logic                    exact_length;
    logic                    rcb_end;
    logic                    dropped;
  } cpl_head_t;

  // request between the input register and the issue stage
  typedef struct packed {
    req_kind_e               kind;
    logic                    first;
    logic                    last;
    logic [S_AXI_ID_W-1:0]   axi_id;
    logic [7:0]              axi_len;
    logic [2:0]              axi_size;
    logic [OFFSET_W-1:0]     first_end;
    logic [GRANULE_W:0]      granules;
    logic [BYTE_COUNT_W-1:0] byte_count;
    ob_np_t                  np;
    slot_info_t              info;
  } issue_t;

  // true once the clearance pulse count has passed index
  function automatic logic clear_passed(input logic [CLEAR_W-1:0] pulses,
                                        input logic [CLEAR_W-1:0] index);
    logic [CLEAR_W-1:0] distance;
    distance = pulses - index - CLEAR_W'(1);
    return !distance[CLEAR_W-1];
  endfunction

  // fold a finished completion into the released state of its request
  function automatic release_t release_merge(
      input release_t old, input logic [OFFSET_W-1:0] written, input logic waits,
      input logic [CLEAR_W-1:0] index, input logic [CLEAR_W-1:0] pulses);
    release_t next;
    logic     old_clear;
    old_clear = !old.waiting || clear_passed(pulses, old.index);
    next = old;
    next.written = written;
    if (waits) begin
      next.released = old_clear ? old.written : old.released;
      next.index = index;
      next.waiting = 1'b1;
    end else if (old_clear) begin
      next.released = written;
      next.waiting  = 1'b0;
    end
    return next;
  endfunction

endpackage
