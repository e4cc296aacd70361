// ============================================================================
// sw_efuse_model.sv : one-time programmable fuse array model
// ============================================================================

package sw_efuse_pkg;

  // --------------------------------------------------------------------------
  // Array contents and settings
  // --------------------------------------------------------------------------

  // The contents live in a class so that they outlast the model's reset and
  // the testbench can write images and faults without hierarchical names.
  class efuse_state;
    int unsigned words;
    logic [63:0] blown[];
    logic [63:0] dud[];  // bits that fail to blow
    logic [63:0] flip[];  // bits that read inverted
    int unsigned read_latency;
    int unsigned max_latency;
    int unsigned bit_cycles;  // program time per blown bit
    int unsigned setup_cycles;  // program time before the first bit
    int unsigned reads;
    int unsigned burns;
    int cut_burn;  // burn number that the cut hook stops
    int unsigned cut_bits;  // bits of that burn blown before the cut
    bit cut_hit;
    int unsigned burn_order[64];  // bit indices in the order a burn blows them
    int unsigned word_reads[];
    int unsigned word_burns[];
    string problems[$];  // port rule breaches, for the testbench to report

    function new(int unsigned words, int unsigned max_latency);
      this.words        = words;
      this.max_latency  = max_latency;
      this.read_latency = max_latency;
      this.bit_cycles   = 2;
      this.setup_cycles = 4;
      blown             = new[words];
      dud               = new[words];
      flip              = new[words];
      word_reads        = new[words];
      word_burns        = new[words];
      erase();
    endfunction

    // A fresh die, for the next test
    function void erase();
      foreach (blown[i]) begin
        blown[i] = '0;
        dud[i]   = '0;
        flip[i]  = '0;
      end
      clear_counts();
      cut_burn = -1;
      cut_bits = 0;
      foreach (burn_order[b]) burn_order[b] = b;
    endfunction

    function void clear_counts();
      reads = 0;
      burns = 0;
      foreach (word_reads[i]) begin
        word_reads[i] = 0;
        word_burns[i] = 0;
      end
    endfunction

    function void set_program_timing(int unsigned setup, int unsigned per_bit);
      setup_cycles = setup;
      bit_cycles   = (per_bit < 1) ? 1 : per_bit;
    endfunction

    function void set_latency(int unsigned cycles);
      if (cycles < 1 || cycles > max_latency) begin
        $fatal(1, "efuse: read latency %0d outside 1 to %0d", cycles, max_latency);
      end
      read_latency = cycles;
    endfunction

    // Contents written by a tester before the device is powered
    function void preset(int unsigned index, logic [63:0] value);
      blown[index] = blown[index] | value;
    endfunction

    function logic [63:0] blowable(int unsigned index, logic [63:0] value);
      return value & ~dud[index];
    endfunction

    // Bits only ever go from 0 to 1
    function void blow(int unsigned index, int unsigned bit_index);
      blown[index][bit_index] = 1'b1;
    endfunction

    function void inject_flips(int unsigned index, logic [63:0] bits);
      flip[index] = flip[index] ^ bits;
    endfunction

    function logic [63:0] read_value(int unsigned index);
      return blown[index] ^ flip[index];
    endfunction

    // Any permutation of the 64 bit indices, lowest bit first after erase()
    function void set_burn_order(int unsigned order[64]);
      bit seen[64];
      foreach (order[k]) begin
        if (order[k] > 63 || seen[order[k]]) $fatal(1, "efuse: burn order is not a permutation");
        seen[order[k]] = 1;
      end
      burn_order = order;
    endfunction

    // Stop burn number `burn` (counted from now) after `bits` of its bits
    function void arm_cut(int burn, int unsigned bits);
      burns    = 0;
      cut_burn = burn;
      cut_bits = bits;
      cut_hit  = 0;
    endfunction
  endclass

  efuse_state state;

endpackage

module sw_efuse_model #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type fuse_req_t = sw_build_pkg::fuse_req_t,
    parameter type fuse_rsp_t = sw_build_pkg::fuse_rsp_t,
    parameter int unsigned MAX_READ_LATENCY = 150,
    localparam int unsigned WORDS = CFG.fuse_bits / 64
) (
    input  logic      clk,
    input  logic      rst_n,
    input  fuse_req_t req,
    output fuse_rsp_t rsp,
    output logic      cut
);

  import sw_efuse_pkg::*;

  initial begin
    if (state == null) state = new(WORDS, MAX_READ_LATENCY);
  end

  // --------------------------------------------------------------------------
  // Operation in progress
  // --------------------------------------------------------------------------

  typedef enum int {
    OP_NONE,
    OP_READ,
    OP_BURN
  } op_e;

  op_e                op;
  int unsigned        op_index;
  int unsigned        op_cycles;
  logic        [63:0] op_bits;
  int unsigned        op_blown;
  logic               op_cut;
  logic               ready;
  logic               rvalid;
  logic        [63:0] rdata;

  assign ready = rst_n && op == OP_NONE && !rvalid && !cut;

  always_comb begin
    rsp        = '0;
    rsp.ready  = ready;
    rsp.rvalid = rvalid;
    rsp.rdata  = rdata;
  end

  function automatic void problem(string text);
    state.problems.push_back(text);
    $error("efuse: %s", text);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // A burn cut by reset keeps the bits already blown.
      op     <= OP_NONE;
      rvalid <= 1'b0;
      rdata  <= '0;
      cut    <= 1'b0;
      if (state != null) state.cut_burn = -1;
    end else begin
      rvalid <= 1'b0;

      // Accept
      if (ready && (req.read || req.burn)) begin
        if (req.read && req.burn) problem("read and burn in one request");
        if (32'(req.addr) >= WORDS)
          problem($sformatf("address %0d outside the array", req.addr));
        op_index  <= 32'(req.addr);
        op_cycles <= 0;
        op_blown  <= 0;
        op_cut    <= 1'b0;
        if (req.read && 32'(req.addr) < WORDS) begin
          state.reads++;
          state.word_reads[req.addr]++;

          // The data leaves L cycles after this one, so a latency of one
          // answers in the next cycle without entering OP_READ.
          if (state.read_latency <= 1) begin
            rvalid <= 1'b1;
            rdata  <= state.read_value(32'(req.addr));
          end else begin
            op <= OP_READ;
          end
        end else if (req.burn && 32'(req.addr) < WORDS) begin
          if (state.blown[req.addr] != '0)
            problem($sformatf(
                    "burn of word %0d, which already holds 0x%016h", req.addr, state.blown[req.addr]));
          op      <= OP_BURN;
          op_bits <= state.blowable(32'(req.addr), req.wdata);
          op_cut  <= state.cut_burn == int'(state.burns);
          state.burns++;
          state.word_burns[req.addr]++;
        end
      end

      // Read
      if (op == OP_READ) begin
        op_cycles <= op_cycles + 1;
        if (op_cycles + 2 >= state.read_latency) begin
          op     <= OP_NONE;
          rvalid <= 1'b1;
          rdata  <= state.read_value(op_index);
        end
      end

      // Burn, one bit at a time in burn_order
      if (op == OP_BURN && !cut) begin
        op_cycles <= op_cycles + 1;
        if (op_cut && (op_blown == state.cut_bits || op_bits == '0)) begin
          cut <= 1'b1;
          state.cut_hit = 1;
        end else if (op_cycles >= state.setup_cycles &&
                     (op_cycles - state.setup_cycles) % state.bit_cycles == 0) begin
          if (op_bits == '0) begin
            op <= OP_NONE;
          end else begin
            for (int k = 0; k < 64; k++) begin
              if (op_bits[state.burn_order[k]]) begin
                state.blow(op_index, state.burn_order[k]);
                op_bits[state.burn_order[k]] <= 1'b0;
                op_blown <= op_blown + 1;
                break;
              end
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(req.read && req.burn));
  a_request_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req.read || req.burn) && !rsp.ready |=> (req.read || req.burn) && $stable(
      req
  ));
`endif

endmodule
