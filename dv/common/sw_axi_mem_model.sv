// ============================================================================
// sw_axi_mem_model.sv : AXI4 read subordinate with fault injection
// ============================================================================

package sw_axi_mem_pkg;

  // --------------------------------------------------------------------------
  // Contents, faults and knobs
  // --------------------------------------------------------------------------

  typedef struct {
    int unsigned word;
    logic [31:0] mask;
    int          times;
  } corrupt_t;

  typedef struct {
    int unsigned word;
    int          times;
  } slverr_t;

  class axi_mem_store;
    int unsigned        base_word;
    int unsigned        size_words;
    logic        [31:0] words[int unsigned];
    corrupt_t           corruptions         [$];
    slverr_t            slverrs             [$];

    // Latency from an accepted address to the first beat of its burst
    int                 latency_min;
    int                 latency_max;
    int                 arready_percent;
    int                 rgap_percent;
    int                 max_outstanding;
    // ARREADY is raised only after ARVALID has been seen
    bit                 ready_after_valid;

    int                 violations;
    int                 bursts;
    int                 beats;
    int                 max_in_flight;
    int                 page_end_bursts;
    int                 decerr_beats;
    int                 slverr_beats;

    function new(int unsigned base_word, int unsigned size_words);
      this.base_word  = base_word;
      this.size_words = size_words;
      defaults();
      clear_stats();
    endfunction

    function void defaults();
      latency_min       = 2;
      latency_max       = 8;
      arready_percent   = 100;
      rgap_percent      = 0;
      max_outstanding   = 8;
      ready_after_valid = 0;
      corruptions.delete();
      slverrs.delete();
    endfunction

    function void clear_stats();
      violations      = 0;
      bursts          = 0;
      beats           = 0;
      max_in_flight   = 0;
      page_end_bursts = 0;
      decerr_beats    = 0;
      slverr_beats    = 0;
    endfunction

    function void write_word(int unsigned word, logic [31:0] data);
      words[word] = data;
    endfunction

    function bit in_range(int unsigned word);
      return word >= base_word && word < base_word + size_words;
    endfunction

    function void corrupt(int unsigned word, logic [31:0] mask, int times);
      corruptions.push_back('{word, mask, times});
    endfunction

    function void inject_slverr(int unsigned word, int times);
      slverrs.push_back('{word, times});
    endfunction

    function void violation(string text);
      violations++;
      $error("AXI rule: %s", text);
    endfunction

    // One read of one word, with every matching fault applied once
    function void read(int unsigned word, output logic [31:0] data, output logic [1:0] resp);
      resp = 2'b00;
      if (!in_range(word)) begin
        data = '0;
        resp = 2'b11;
        decerr_beats++;
        return;
      end
      data = words.exists(word) ? words[word] : '0;
      foreach (corruptions[i]) begin
        if (corruptions[i].word == word && corruptions[i].times > 0) begin
          data = data ^ corruptions[i].mask;
          corruptions[i].times--;
        end
      end
      foreach (slverrs[i]) begin
        if (slverrs[i].word == word && slverrs[i].times > 0) begin
          resp = 2'b10;
          slverrs[i].times--;
        end
      end
      if (resp == 2'b10) slverr_beats++;
    endfunction
  endclass

endpackage

// ============================================================================
// Subordinate
// ============================================================================

module sw_axi_mem_model #(
    parameter type axi_req_t = sw_pkg::sw_axi_req_t,
    parameter type axi_rsp_t = sw_pkg::sw_axi_rsp_t
) (
    input  logic     clk,
    input  logic     rst_n,
    input  axi_req_t axi_req,
    output axi_rsp_t axi_rsp
);

  import sw_axi_mem_pkg::*;

  localparam int unsigned PAGE_WORDS = 1024;

  typedef struct {
    int unsigned     word;
    int              len;
    longint unsigned due;
    logic [3:0]      id;
  } burst_t;

  axi_mem_store    store;
  burst_t          pending      [$];
  int              beat_index;
  longint unsigned cycle;
  axi_req_t        last_req;
  logic            last_arready;

  // --------------------------------------------------------------------------
  // Address and read data channels
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      beat_index = 0;
      axi_rsp      <= '0;
      last_req     <= '0;
      last_arready <= 1'b0;
      cycle        <= cycle + 1;
    end else if (store != null) begin
      axi_rsp_t next;
      next = axi_rsp;
      cycle <= cycle + 1;

      // Manager rules on the address channel
      if (last_req.arvalid && !last_arready) begin
        if (!axi_req.arvalid) store.violation("ARVALID dropped before ARREADY");
        else if (axi_req.araddr != last_req.araddr || axi_req.arlen != last_req.arlen ||
                 axi_req.arid != last_req.arid || axi_req.arsize != last_req.arsize ||
                 axi_req.arburst != last_req.arburst) begin
          store.violation("AR payload changed while waiting");
        end
      end

      if (axi_req.arvalid && axi_rsp.arready) begin
        burst_t          burst;
        int unsigned     word;
        longint unsigned ready_at;
        word = axi_req.araddr >> 2;
        if (axi_req.arburst != 2'b01) store.violation("burst type is not INCR");
        if (axi_req.arsize != 3'd2) store.violation("beat size is not one word");
        if (axi_req.araddr[1:0] != 2'b00) store.violation("unaligned address");
        if (axi_req.arlen > 8'd15) store.violation("burst longer than 16 beats");
        if ((word % PAGE_WORDS) + int'(axi_req.arlen) + 1 > PAGE_WORDS) begin
          store.violation("burst crosses a 4 KB boundary");
        end
        if ((word % PAGE_WORDS) + int'(axi_req.arlen) + 1 == PAGE_WORDS) store.page_end_bursts++;
        ready_at = cycle + longint'($urandom_range(store.latency_max, store.latency_min));
        // Bursts on one ID complete in order
        if (pending.size() != 0 && ready_at < pending[$].due) ready_at = pending[$].due;
        burst = '{word, int'(axi_req.arlen) + 1, ready_at, axi_req.arid};
        pending.push_back(burst);
        store.bursts++;
        if (pending.size() > store.max_in_flight) store.max_in_flight = pending.size();
      end

      // Read data, held until taken
      if (axi_rsp.rvalid && axi_req.rready) begin
        store.beats++;
        next.rvalid = 1'b0;
        if (axi_rsp.rlast) begin
          void'(pending.pop_front());
          beat_index = 0;
        end else begin
          beat_index = beat_index + 1;
        end
      end

      if (!next.rvalid && pending.size() != 0 && pending[0].due <= cycle && $urandom_range(
              99
          ) >= store.rgap_percent) begin
        logic [31:0] data;
        logic [ 1:0] resp;
        store.read(pending[0].word + beat_index, data, resp);
        next.rvalid = 1'b1;
        next.rid    = pending[0].id;
        next.rdata  = data;
        next.rresp  = resp;
        next.rlast  = (beat_index == pending[0].len - 1);
      end

      if (pending.size() >= store.max_outstanding) next.arready = 1'b0;
      else if (store.ready_after_valid && !axi_req.arvalid) next.arready = 1'b0;
      else next.arready = ($urandom_range(99) < store.arready_percent);

      last_req     <= axi_req;
      last_arready <= axi_rsp.arready;
      axi_rsp      <= next;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  a_arvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !axi_req.arvalid);
  a_no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !(axi_req.arvalid && axi_rsp.arready) && !(axi_rsp.rvalid && axi_req.rready));
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.arvalid && !axi_rsp.arready |=> axi_req.arvalid &&
      $stable(
      {axi_req.arid, axi_req.araddr, axi_req.arlen, axi_req.arsize, axi_req.arburst}
  ));
  a_ar_incr :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.arvalid |-> axi_req.arburst == 2'b01 && axi_req.arlen < 8'd16);
  a_ar_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.arvalid |-> {1'b0, axi_req.araddr[11:2]} + 11'(axi_req.arlen) < 11'(PAGE_WORDS));
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_rsp.rvalid && !axi_req.rready |=> axi_rsp.rvalid &&
      $stable(
      {axi_rsp.rid, axi_rsp.rdata, axi_rsp.rresp, axi_rsp.rlast}
  ));

endmodule
