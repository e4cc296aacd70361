// ============================================================================
// sw_pkg.sv : build configuration, bus structs and CRC helpers
// ============================================================================

package sw_pkg;

  // --------------------------------------------------------------------------
  // Build configuration
  // --------------------------------------------------------------------------

  localparam int unsigned SW_GEOM_CLASSES = 4;

  typedef struct packed {
    int unsigned bus_width;  // W, bits per packet-bus beat
    int unsigned num_nodes;  // scan nodes
    int unsigned max_chains;  // chains per node
    int unsigned max_channels;  // CH_MAX, input channels of a compressed node
    int unsigned num_mems;  // memories
    int unsigned num_groups;  // BIST groups
    int unsigned mems_per_group;  // memories per group
    int unsigned fuse_bits;  // eFuse array size
    int unsigned packet_max;  // P_MAX, widest packet in bits
    int unsigned beat_fifo_depth;  // stimulus beat FIFO entries
    int unsigned ctrl_depth;  // sequencer control queue entries
    int unsigned unload_depth;  // sequencer unload queue entries
    int unsigned egress_depth;  // egress replay queue entries, payload beats
    int unsigned frame_depth;  // egress frame queue entries
    int unsigned out_depth;  // egress output queue entries, finished beats
    int unsigned record_depth;  // egress record queue entries
    int unsigned tree_levels;  // register levels of each fan-out and merge tree
    int unsigned ack_max;  // slowest specified core acknowledge, cycles
    int unsigned ack_timeout;  // capture handshake timeout per phase, cycles
    logic [31:0] idcode;  // TAP IDCODE
    logic [SW_GEOM_CLASSES-1:0][9:0] geom_rows;  // rows per geometry class
    logic [SW_GEOM_CLASSES-1:0][3:0] geom_cols;  // column groups per class
  } sw_cfg_t;

  localparam sw_cfg_t SW_CFG_LARGE = '{
      bus_width: 32,
      num_nodes: 48,
      max_chains: 64,
      max_channels: 8,
      num_mems: 256,
      num_groups: 8,
      mems_per_group: 32,
      fuse_bits: 4096,
      packet_max: 4096,
      beat_fifo_depth: 128,
      ctrl_depth: 256,
      unload_depth: 512,
      egress_depth: 1024,
      frame_depth: 256,
      out_depth: 128,
      record_depth: 16,
      tree_levels: 3,
      ack_max: 4,
      ack_timeout: 8,
      idcode: 32'h1535_0001,
      geom_rows: {10'd128, 10'd384, 10'd256, 10'd512},
      geom_cols: {4'd2, 4'd8, 4'd4, 4'd8}
  };

  localparam sw_cfg_t SW_CFG_SMALL = '{
      bus_width: 8,
      num_nodes: 6,
      max_chains: 32,
      max_channels: 4,
      num_mems: 32,
      num_groups: 2,
      mems_per_group: 16,
      fuse_bits: 1024,
      packet_max: 1024,
      beat_fifo_depth: 128,
      ctrl_depth: 64,
      unload_depth: 512,
      egress_depth: 1024,
      frame_depth: 64,
      out_depth: 128,
      record_depth: 16,
      tree_levels: 2,
      ack_max: 4,
      ack_timeout: 8,
      idcode: 32'h1535_1001,
      geom_rows: {10'd128, 10'd384, 10'd256, 10'd512},
      geom_cols: {4'd2, 4'd8, 4'd4, 4'd8}
  };

  // --------------------------------------------------------------------------
  // Frame format
  // --------------------------------------------------------------------------

  localparam logic [31:0] SW_SYNC_WORD = 32'h1ACF_FC1D;
  localparam logic [7:0] SW_HCRC_POLY = 8'h07;
  localparam logic [7:0] SW_HCRC_INIT = 8'hFF;
  localparam logic [31:0] SW_CRC32C_POLY = 32'h82F6_3B78;  // reflected form
  localparam logic [31:0] SW_CRC32C_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] SW_CRC32C_XOR = 32'hFFFF_FFFF;

  localparam int unsigned SW_SEQ_W = 8;
  localparam int unsigned SW_COUNT_W = 12;
  localparam int unsigned SW_PATLEN_W = 16;
  localparam int unsigned SW_CHAINLEN_W = 16;
  localparam int unsigned SW_PSN_W = 16;
  localparam int unsigned SW_MISS_W = 4;

  typedef enum logic [1:0] {
    SW_KIND_SYNC    = 2'd0,
    SW_KIND_HEADER  = 2'd1,
    SW_KIND_PAYLOAD = 2'd2,
    SW_KIND_CRC     = 2'd3
  } sw_kind_e;

  typedef struct packed {
    logic                  reserved;
    logic                  bank;
    logic                  last;
    logic                  first;
    logic [SW_SEQ_W-1:0]   seq;
    logic [SW_COUNT_W-1:0] count;
    logic [7:0]            hcrc;
  } sw_header_t;

  typedef enum logic [1:0] {
    SW_CAP_NONE       = 2'd0,
    SW_CAP_CAPTURED   = 2'd1,
    SW_CAP_SUPPRESSED = 2'd2,
    SW_CAP_TIMEOUT    = 2'd3
  } sw_cap_e;

  // Egress status header, sent in place of the ingress header
  typedef struct packed {
    logic [1:0]           reserved;
    logic                 record_frame;
    logic                 cut;
    logic                 prov;
    sw_cap_e              cap;
    logic [SW_MISS_W-1:0] miss;
    logic                 adopt;
    logic                 cmp_fail;
    logic                 overrun;
    logic                 crc_error;
    logic                 rec_valid;
    logic [SW_SEQ_W-1:0]  rec_seq;
    logic [SW_SEQ_W-1:0]  seq;
  } sw_status_t;

  // unmatched marks a record that no mirrored frame's status header stands
  // for, so the egress owes it a record frame.
  typedef struct packed {
    logic                 unmatched;
    logic [SW_SEQ_W-1:0]  seq;
    logic                 cut;
    logic                 crc_error;
    logic                 overrun;
    logic                 cmp_fail;
    logic                 adopt;
    logic [SW_MISS_W-1:0] miss;
    sw_cap_e              cap;
  } sw_record_t;

  // --------------------------------------------------------------------------
  // Configuration bus
  // --------------------------------------------------------------------------

  localparam int unsigned SW_ADDR_W = 20;

  typedef struct packed {
    logic                 valid;
    logic                 write;
    logic [SW_ADDR_W-1:0] addr;
    logic [31:0]          wdata;
    logic [3:0]           strb;
  } sw_cfg_req_t;

  typedef struct packed {
    logic        ready;
    logic        err;
    logic [31:0] rdata;
  } sw_cfg_rsp_t;

  // --------------------------------------------------------------------------
  // APB4 completer
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic                 psel;
    logic                 penable;
    logic                 pwrite;
    logic [SW_ADDR_W-1:0] paddr;
    logic [31:0]          pwdata;
    logic [3:0]           pstrb;
    logic [2:0]           pprot;
  } sw_apb_req_t;

  typedef struct packed {
    logic        pready;
    logic        pslverr;
    logic [31:0] prdata;
  } sw_apb_rsp_t;

  // --------------------------------------------------------------------------
  // AXI4 read manager
  // --------------------------------------------------------------------------

  localparam int unsigned SW_AXI_ID_W = 4;
  localparam int unsigned SW_AXI_ADDR_W = 32;
  localparam int unsigned SW_AXI_DATA_W = 32;

  typedef struct packed {
    logic                     arvalid;
    logic [SW_AXI_ID_W-1:0]   arid;
    logic [SW_AXI_ADDR_W-1:0] araddr;
    logic [7:0]               arlen;
    logic [2:0]               arsize;
    logic [1:0]               arburst;
    logic                     rready;
  } sw_axi_req_t;

  typedef struct packed {
    logic                     arready;
    logic                     rvalid;
    logic [SW_AXI_ID_W-1:0]   rid;
    logic [SW_AXI_DATA_W-1:0] rdata;
    logic [1:0]               rresp;
    logic                     rlast;
  } sw_axi_rsp_t;

  // --------------------------------------------------------------------------
  // Memory test and repair ports
  // --------------------------------------------------------------------------

  localparam int unsigned SW_MEM_ROW_W = 9;
  localparam int unsigned SW_MEM_COL_W = 3;
  localparam int unsigned SW_MEM_DATA_W = 16;
  localparam int unsigned SW_SPARES = 2;

  typedef enum logic [1:0] {
    SW_SPARE_NONE = 2'd0,
    SW_SPARE_ROW  = 2'd1,
    SW_SPARE_COL  = 2'd2
  } sw_spare_sel_e;

  // hold and intact belong to the transparent hold handshake, one set per
  // memory, and stay low in every other run.
  typedef struct packed {
    logic                     hold;
    logic                     intact;
    logic                     en;
    logic                     we;
    sw_spare_sel_e            spare_sel;
    logic [SW_MEM_ROW_W-1:0]  row;
    logic [SW_MEM_COL_W-1:0]  col;
    logic [SW_MEM_DATA_W-1:0] wdata;
  } sw_mem_req_t;

  typedef struct packed {
    logic                     hold_ack;
    logic [SW_MEM_DATA_W-1:0] rdata;
  } sw_mem_rsp_t;

  typedef struct packed {
    logic [SW_SPARES-1:0]                   row_en;
    logic [SW_SPARES-1:0][SW_MEM_ROW_W-1:0] row_addr;
    logic [SW_SPARES-1:0]                   col_en;
    logic [SW_SPARES-1:0][SW_MEM_COL_W-1:0] col_addr;
  } sw_repair_t;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  localparam logic [SW_ADDR_W-1:0] SW_BASE_GLOBAL = 20'h0_0000;
  localparam logic [SW_ADDR_W-1:0] SW_BASE_SCHED = 20'h0_1000;
  localparam logic [SW_ADDR_W-1:0] SW_BASE_NODE = 20'h1_0000;
  localparam logic [SW_ADDR_W-1:0] SW_BASE_BIST = 20'h4_0000;
  localparam logic [SW_ADDR_W-1:0] SW_BASE_FUSE = 20'h6_0000;
  localparam logic [SW_ADDR_W-1:0] SW_BASE_SRC = 20'h7_0000;
  localparam int unsigned SW_NODE_SPAN_W = 12;

  // --------------------------------------------------------------------------
  // Event pulses to the counters and interrupts
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic       frame_ok;
    logic       crc_err;
    logic       missing;
    logic [8:0] miss_add;
    logic       lock_loss;
    logic       capture;
    logic       suppressed;
    logic       overrun;
    logic       timeout;
    logic       adopted;
    logic       abandoned;
    logic       hdr_reject;
    logic       rec_ovf;
    logic       bank_done;
  } sw_events_t;

  // --------------------------------------------------------------------------
  // Pipeline latencies shared by the sequencer, nodes and egress
  // --------------------------------------------------------------------------

  // Capture window budget T_W in cycles
  localparam int unsigned SW_WINDOW_BUDGET = 40;

  // Packets a node holds for unload
  localparam int unsigned SW_WINDOW = 4;
  // Unload beats per command
  localparam int unsigned SW_UNLOAD_BEATS = 2;
  // Command at the node input to its window entry being readable
  localparam int unsigned SW_NODE_CMD_LAT = 4;
  // Unload part at the node input to the node's registered reply
  localparam int unsigned SW_NODE_UNL_LAT = 6;
  // Verdict command at the node input to the node's registered fail flag
  localparam int unsigned SW_NODE_VRD_LAT = 4;
  // Merged reply at the egress input to the finished beat in the output queue
  localparam int unsigned SW_EGRESS_MERGE_LAT = 2;

  // Sequencer command register to the merged reply at the egress input
  function automatic int unsigned sw_reply_lat(int unsigned tree_levels);
    return 2 * tree_levels + SW_NODE_UNL_LAT;
  endfunction

  // Unload issue to the return of its output queue credit at the sequencer
  function automatic int unsigned sw_credit_loop(int unsigned tree_levels);
    return sw_reply_lat(tree_levels) + SW_EGRESS_MERGE_LAT + 1;
  endfunction

  // Shortest delivered frame in beats: sync, header and CRC of COUNT zero
  function automatic int unsigned sw_frame_min(int unsigned bus_width);
    return 3 * 32 / bus_width;
  endfunction

  // Free control and unload entries a frame start needs to be admitted. The
  // last admitted frame can still take three control items.
  function automatic int unsigned sw_admit_reserve(int unsigned bus_width, int unsigned tree_levels,
                                                   int unsigned beat_fifo_depth);
    return (2 * SW_WINDOW_BUDGET + beat_fifo_depth + sw_credit_loop(tree_levels) +
            sw_frame_min(bus_width) - 1) / sw_frame_min(bus_width) + 3;
  endfunction

  // --------------------------------------------------------------------------
  // Decompressor ring tables
  // --------------------------------------------------------------------------

  `include "sw_ring_tables.svh"

  // --------------------------------------------------------------------------
  // CRC helpers
  // --------------------------------------------------------------------------

  // Bits are taken in stream order, bit 0 first
  function automatic logic [31:0] sw_crc32c_step(logic [31:0] crc, logic [31:0] data,
                                                 int unsigned nbits);
    logic [31:0] next;
    next = crc;
    for (int unsigned i = 0; i < 32; i++) begin
      if (i < nbits) begin
        if (next[0] ^ data[i]) next = (next >> 1) ^ SW_CRC32C_POLY;
        else next = next >> 1;
      end
    end
    return next;
  endfunction

  // Header check over bits 31:8, bit 8 first
  function automatic logic [7:0] sw_hcrc8(logic [31:0] header);
    logic [7:0] crc;
    crc = SW_HCRC_INIT;
    for (int unsigned i = 8; i < 32; i++) begin
      if (crc[7] ^ header[i]) crc = {crc[6:0], 1'b0} ^ SW_HCRC_POLY;
      else crc = {crc[6:0], 1'b0};
    end
    return crc;
  endfunction

endpackage
