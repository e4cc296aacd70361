// ============================================================================
// sw_types.svh : build-dependent port and stream structs
// ============================================================================

// ----------------------------------------------------------------------------
// Derived widths
// ----------------------------------------------------------------------------

localparam int unsigned W = SW_CFG.bus_width;
localparam int unsigned NODES = SW_CFG.num_nodes;
localparam int unsigned CHAINS = SW_CFG.max_chains;
localparam int unsigned CH_MAX = SW_CFG.max_channels;
localparam int unsigned MEMS = SW_CFG.num_mems;
localparam int unsigned GROUPS = SW_CFG.num_groups;
localparam int unsigned FUSE_WORDS = SW_CFG.fuse_bits / 64;
localparam int unsigned FUSE_ADDR_W = $clog2(FUSE_WORDS);
localparam int unsigned PHASE_W = $clog2(SW_CFG.packet_max);
localparam int unsigned PLEN_W = PHASE_W + 1;
localparam int unsigned CCOUNT_W = $clog2(CHAINS) + 1;
localparam int unsigned BEATS_W = sw_pkg::SW_COUNT_W + PLEN_W;
localparam int unsigned NODE_INDEX_W = (NODES > 1) ? $clog2(NODES) : 1;

// ----------------------------------------------------------------------------
// Core clock-controller port
// ----------------------------------------------------------------------------

typedef struct packed {
  logic              shift;
  logic              capture_req;
  logic [CHAINS-1:0] scan_in;
} core_req_t;

typedef struct packed {
  logic              capture_ack;
  logic [CHAINS-1:0] scan_out;
} core_rsp_t;

// ----------------------------------------------------------------------------
// eFuse port
// ----------------------------------------------------------------------------

typedef struct packed {
  logic                   read;
  logic                   burn;
  logic [FUSE_ADDR_W-1:0] addr;
  logic [63:0]            wdata;
} fuse_req_t;

typedef struct packed {
  logic        ready;
  logic        rvalid;
  logic [63:0] rdata;
} fuse_rsp_t;

// ----------------------------------------------------------------------------
// Slot map
// ----------------------------------------------------------------------------

typedef struct packed {
  logic                           valid;
  logic [PLEN_W-1:0]              plen;
  logic [sw_pkg::SW_PATLEN_W-1:0] patlen;
  logic [sw_pkg::SW_COUNT_W-1:0]  limit;
} bank_t;

// The compare and compress bits select one of the four modes. The channels
// and qlog fields apply only with compress set.
typedef struct packed {
  logic                enable;
  logic                compare;
  logic                compress;
  logic [3:0]          channels;
  logic [1:0]          qlog;
  logic [CCOUNT_W-1:0] count;
  logic [PHASE_W-1:0]  offset;
} nmap_t;

// X-mask write taken by the slot scheduler, for the node that holds the
// mask. half selects chains 63 to 32, and strb holds the byte strobes.
typedef struct packed {
  logic                    valid;
  logic [NODE_INDEX_W-1:0] node;
  logic                    bank;
  logic                    half;
  logic [3:0]              strb;
  logic [31:0]             data;
} xmask_wr_t;

// ----------------------------------------------------------------------------
// Framer output stream
// ----------------------------------------------------------------------------

typedef struct packed {
  logic [sw_pkg::SW_SEQ_W-1:0]   seq;
  logic                          first;
  logic                          last;
  logic                          bank;
  logic [sw_pkg::SW_COUNT_W-1:0] count;
  logic                          prov;
  logic                          adopt;
  logic                          cut;
  logic [sw_pkg::SW_SEQ_W-1:0]   miss;
  logic                          miss_unknown;
  logic                          unmatched;
} fdesc_t;

typedef struct packed {
  logic             beat;
  sw_pkg::sw_kind_e kind;
  logic             sof;
  logic             eof;
  logic [W-1:0]     data;
  logic             desc_valid;
  fdesc_t           desc;
  logic             vrd_valid;
  logic             vrd_crc_ok;
  logic             vrd_cut;
} fstream_t;

// Beat in the framer delay line
typedef struct packed {
  logic             keep;
  sw_pkg::sw_kind_e kind;
  logic             sof;
  logic             eof;
  logic             crc_ok;
  logic             adopt_rec;
  logic             cut;
  logic             bank;
  logic [W-1:0]     data;
} fentry_t;

// ----------------------------------------------------------------------------
// Sequencer to egress
// ----------------------------------------------------------------------------

// Every beat of a delivered frame, in stream order. prov, seq, bank and
// empty are valid with sof, and empty marks a frame with COUNT of zero.
typedef struct packed {
  logic                        beat;
  sw_pkg::sw_kind_e            kind;
  logic                        sof;
  logic                        eof;
  logic                        last_payload;
  logic [W-1:0]                data;
  logic                        prov;
  logic [sw_pkg::SW_SEQ_W-1:0] seq;
  logic                        bank;
  logic                        empty;
} ebeat_t;

// Unload beats in the command issued this cycle, and output queue credit
typedef struct packed {logic [1:0] count;} eunload_t;

typedef struct packed {logic credit;} ecredit_t;

// ----------------------------------------------------------------------------
// Sequencer command to every node
// ----------------------------------------------------------------------------

// Unload of one delivered payload beat. The beat holds W bits from bit phase
// of packet psn, and from bit 0 of packet psn + 1 when has_next is set.
// shifted[0] and shifted[1] tell whether packet psn and packet psn + 1 were
// shifted (one) or skipped (zero). done is set when the beat holds the last
// bit of packet psn, which frees that packet's window entry.
typedef struct packed {
  logic                        valid;
  logic                        bank;
  logic [PHASE_W-1:0]          phase;
  logic [sw_pkg::SW_PSN_W-1:0] psn;
  logic                        has_next;
  logic [1:0]                  shifted;
  logic                        done;
} unload_t;

typedef struct packed {
  logic                        frame;
  logic                        first;
  logic                        bank;
  logic [1:0]                  nbeats;
  logic [2*W-1:0]              data;
  logic [PHASE_W-1:0]          phase;
  logic [sw_pkg::SW_PSN_W-1:0] psn;
  logic                        has_next;
  logic                        ends;
  logic                        verdict;
  logic                        commit;
  logic                        invalidate;
  logic                        capture;
  unload_t [1:0]               unload;
} cmd_t;

typedef struct packed {
  logic busy;
  logic timeout;
  logic cmp_fail;
} nstat_t;

// ----------------------------------------------------------------------------
// Node reply to an unload, merged by the OR tree
// ----------------------------------------------------------------------------

// Lanes W-1:0 answer unload[0] of the command and lanes 2W-1:W unload[1]
typedef struct packed {
  logic [2*W-1:0] data;
  logic [2*W-1:0] own;
} reply_t;
