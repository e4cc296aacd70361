// ============================================================================
// tb_bist_example.sv : transparent sequencer on the specified worked example
// ============================================================================

module tb_bist_example;

  import sw_pkg::*;

  localparam int unsigned ROWS = 2;
  localparam int unsigned COLS = 2;
  localparam int unsigned READS = 20;
  localparam int unsigned TEST_CYCLES = 60;

  // --------------------------------------------------------------------------
  // Expected streams
  // --------------------------------------------------------------------------

  // Row i of the example: address, test read data and write data
  localparam logic [READS-1:0][1:0] ADDRESS = {
    2'd3, 2'd2, 2'd1, 2'd0, 2'd0, 2'd1, 2'd2, 2'd3, 2'd3, 2'd2,
    2'd1, 2'd0, 2'd0, 2'd1, 2'd2, 2'd3, 2'd3, 2'd2, 2'd1, 2'd0
  };
  localparam logic [READS-1:0][15:0] WRITE_DATA = {
    16'h8001, 16'h0F0F, 16'hABCD, 16'h1234, 16'h4761, 16'h0167, 16'hA5A5, 16'hD554,
    16'h2AAB, 16'h5A5A, 16'hFE98, 16'hB89E, 16'h1234, 16'hABCD, 16'h0F0F, 16'h8001,
    16'h7FFE, 16'hF0F0, 16'h5432, 16'hEDCB
  };
  localparam logic [31:0] SIGNATURE = 32'hF567_1225;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------

  logic                       start;
  logic        [15:0][19:0]   program_word;
  sw_mem_req_t                req;
  logic        [15:0]         rdata;
  logic                       busy;
  logic                       done;
  logic                       aborted;
  logic                       testing;
  logic        [31:0]         sig_predict;
  logic        [31:0]         sig_test;
  logic                       fail_valid;
  logic        [ 8:0]         fail_row;
  logic        [ 2:0]         fail_col;
  logic                       fail_intermittent;
  logic        [ 3:0]         spare_fail;
  logic                       any_fail;

  sw_bist_seq #(
      .mem_req_t(sw_mem_req_t)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start),
      .mode             (2'd3),
      .rows             (10'(ROWS)),
      .cols             (4'(COLS)),
      .program_word     (program_word),
      .backgrounds      (4'b0011),
      .repeats          (3'd0),
      .abort_run        (1'b0),
      .stop             (1'b0),
      .clear            (1'b0),
      .req              (req),
      .rdata            (rdata),
      .busy             (busy),
      .done             (done),
      .aborted          (aborted),
      .testing          (testing),
      .sig_predict      (sig_predict),
      .sig_test         (sig_test),
      .fail_valid       (fail_valid),
      .fail_row         (fail_row),
      .fail_col         (fail_col),
      .fail_intermittent(fail_intermittent),
      .spare_fail       (spare_fail),
      .any_fail         (any_fail)
  );

  // Address a holds row a of the example, ascending order (0,0), (1,0), (0,1), (1,1)
  logic [3:0][15:0] memory;

  always @(posedge clk) begin
    if (req.en) begin
      if (req.we) memory[{req.col[0], req.row[0]}] <= req.wdata;
      else rdata <= memory[{req.col[0], req.row[0]}];
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("ERROR [%0t] %s", $time, what);
    end
  endfunction

  initial begin
    int cycle;
    int first;
    int last;
    int reads;
    int writes;
    passed       = 0;
    failed       = 0;
    program_word = '0;
    program_word[0] = 20'h0_0C02;
    program_word[1] = 20'h0_0612;
    memory       = {16'h8001, 16'h0F0F, 16'hABCD, 16'h1234};
    start        = 1'b0;
    rdata        = '0;
    rst_n        = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start  = 1'b0;
    cycle  = 0;
    first  = -1;
    last   = -1;
    reads  = 0;
    writes = 0;

    // The prediction reads come first, one per cycle, then the test phase
    // with a read, a gap and a write per address
    while (!done && cycle < 400) begin
      @(posedge clk);
      #1;
      if (req.en) begin
        if (first < 0) first = cycle;
        last = cycle;
        check(req.spare_sel == SW_SPARE_NONE, "request outside the main array");
        if (reads + writes < READS) begin
          check(!req.we && ({req.col[0], req.row[0]} == ADDRESS[reads]), $sformatf(
                "prediction request %0d: we %0d address %0d, expected a read of %0d",
                reads, req.we, {req.col[0], req.row[0]}, ADDRESS[reads]));
          check(cycle == first + reads, $sformatf("prediction read %0d in cycle %0d", reads,
                                                   cycle - first));
          reads++;
        end else begin
          int offset;
          int row;
          offset = cycle - first - READS;
          row    = offset / 3;
          check((offset % 3) != 1, $sformatf("test request in the gap at offset %0d", offset));
          if (row < READS) begin
            check({req.col[0], req.row[0]} == ADDRESS[row], $sformatf(
                  "test request at offset %0d: address %0d, expected %0d", offset,
                  {req.col[0], req.row[0]}, ADDRESS[row]));
            if ((offset % 3) == 0) check(!req.we, $sformatf("offset %0d is not a read", offset));
            if ((offset % 3) == 2) begin
              check(req.we && (req.wdata == WRITE_DATA[row]), $sformatf(
                    "write of row %0d: 0x%04h, expected 0x%04h", row, req.wdata,
                    WRITE_DATA[row]));
              writes++;
            end
          end
        end
      end
      cycle++;
    end
    check(done && !aborted, "no end of the run");
    check(last - first + 1 == READS + TEST_CYCLES, $sformatf(
          "%0d cycles from first to last request, expected %0d", last - first + 1,
          READS + TEST_CYCLES));
    check(writes == READS, $sformatf("%0d writes, expected %0d", writes, READS));
    check(sig_predict == SIGNATURE, $sformatf("MISR_P 0x%08h", sig_predict));
    check(sig_test == SIGNATURE, $sformatf("MISR_T 0x%08h", sig_test));
    check(memory == {16'h8001, 16'h0F0F, 16'hABCD, 16'h1234}, "contents not restored");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "worked example failed");
    $finish;
  end

endmodule
