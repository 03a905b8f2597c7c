package onx_axi_slv_pkg;

  import onx_pkg::*;

  // response sources, each keeping its own order (ports are targets 0 to MAX_PORTS-1)
  localparam int unsigned TARGET_W = 3;
  typedef logic [TARGET_W-1:0] target_t;
  localparam target_t TARGET_ROOT = 3'd4;
  localparam target_t TARGET_ERROR = 3'd5;
  localparam target_t TARGET_POSTED = 3'd6;

  localparam int unsigned PAGE_W = 12;
  localparam int unsigned AXI_PAGE_W = AXI_ADDR_W - PAGE_W;
  localparam int unsigned PCIE_PAGE_W = PCIE_ADDR_W - PAGE_W;
  localparam int unsigned ECAM_W = 28;
  localparam int unsigned LANE_W = 5;
  localparam int unsigned WORD_BYTES = HOST_STRB_W;
  localparam int unsigned WORDS_W = 8;
  localparam int unsigned SPAN_W = PAGE_W + 2;
  // beats of a write that waits for its id, held beside the w stage
  localparam int unsigned PARK_BEATS = 4;

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_BUS = 3'd5;
  localparam logic [2:0] SIZE_DWORD = 3'd2;

  typedef enum logic [1:0] {
    ROUTE_MEM      = 2'd0,
    ROUTE_CFG_PORT = 2'd1,
    ROUTE_CFG_ROOT = 2'd2,
    ROUTE_ERROR    = 2'd3
  } route_e;

  // translation window after the configuration stage, in 4 KiB pages
  typedef struct packed {
    logic                   enable;
    logic [AXI_PAGE_W-1:0]  base;
    logic [AXI_PAGE_W:0]    limit;
    logic [PCIE_PAGE_W-1:0] delta;
    logic [PORT_W-1:0]      port;
    logic                   ro;
    logic                   ns;
  } window_t;

  typedef struct packed {
    logic [S_AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } ax_req_t;

  typedef struct packed {
    logic [HOST_DATA_W-1:0] data;
    logic [HOST_STRB_W-1:0] strb;
    logic                   last;
  } w_beat_t;

  // address pipeline, compare stage
  typedef struct packed {
    ax_req_t                ax;
    logic [NUM_WINDOWS-1:0] window_hit;
    logic                   ecam_hit;
    logic                   root_bus;
    logic                   root_device;
    logic [MAX_PORTS-1:0]   secondary_bus;
    logic [MAX_PORTS-1:0]   subordinate_bus;
    logic                   device_zero;
    logic                   burst_ok;
    logic                   cfg_ok;
    logic [SPAN_W-1:0]      last_byte;
    logic [3:0]             cfg_be;
  } addr_cmp_t;

  // address pipeline, routing stage
  typedef struct packed {
    logic [S_AXI_ID_W-1:0]   id;
    logic [7:0]              len;
    logic [2:0]              size;
    route_e                  route;
    logic [1:0]              error_resp;
    logic [PORT_W-1:0]       port;
    logic                    ro;
    logic                    ns;
    logic                    cfg_type1;
    logic [AXI_ADDR_W-1:0]   addr;
    logic [PCIE_PAGE_W-1:0]  delta;
    logic [PAGE_W-1:0]       last_byte;
    logic [BYTE_COUNT_W-1:0] byte_count;
    logic [WORDS_W-1:0]      words;
    logic [3:0]              cfg_be;
  } addr_route_t;

  // decoded request, addr holding the pcie address or, for configuration, the ecam offset, and park
  // set for a write whose beats are held until its id is free
  typedef struct packed {
    logic [S_AXI_ID_W-1:0]   id;
    logic [7:0]              len;
    logic [2:0]              size;
    route_e                  route;
    logic [1:0]              error_resp;
    logic [PORT_W-1:0]       port;
    logic                    ro;
    logic                    ns;
    logic                    cfg_type1;
    logic [PCIE_ADDR_W-1:0]  addr;
    logic [PAGE_W-1:0]       last_byte;
    logic [BYTE_COUNT_W-1:0] byte_count;
    logic [WORDS_W-1:0]      words;
    logic [3:0]              cfg_be;
    logic                    park;
  } dec_req_t;

  // root-bus configuration request to the register block
  typedef struct packed {
    logic                  write;
    logic [4:0]            device;
    logic [2:0]            func;
    logic [9:0]            dword;
    logic [3:0]            be;
    logic [DW_W-1:0]       wdata;
    logic [S_AXI_ID_W-1:0] id;
  } root_req_t;

  typedef struct packed {
    logic [S_AXI_ID_W-1:0] id;
    logic [7:0]            len;
    logic [1:0]            resp;
  } err_read_t;

  // entry towards the posted queues, a data word or the burst header in word.data
  typedef struct packed {
    logic                  is_hdr;
    logic                  drop;
    logic [PORT_W-1:0]     port;
    logic [S_AXI_ID_W-1:0] id;
    ob_word_t              word;
  } post_entry_t;

  typedef struct packed {
    logic   urgent;
    axi_b_t b;
  } post_b_t;

  // configuration write in a port's b order, empty when no byte is enabled and no tlp is sent
  typedef struct packed {
    logic                  empty;
    logic [S_AXI_ID_W-1:0] id;
  } cfg_order_t;

  function automatic logic [PAGE_W-1:0] size_mask(input logic [2:0] size);
    return (PAGE_W'(1) << size) - PAGE_W'(1);
  endfunction

  // byte lanes of a 32-byte word that one beat at this address and size may carry
  function automatic logic [WORD_BYTES-1:0] beat_lanes(input logic [LANE_W-1:0] addr,
                                                       input logic [2:0] size);
    logic [LANE_W-1:0] mask;
    logic [WORD_BYTES-1:0] lanes;
    mask = LANE_W'(size_mask(size));
    for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
      lanes[lane] = (LANE_W'(lane) >= addr) && (((LANE_W'(lane) ^ addr) & ~mask) == '0);
    end
    return lanes;
  endfunction

endpackage
