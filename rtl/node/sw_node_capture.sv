// ============================================================================
// sw_node_capture.sv : node capture handshake with the core clock controller
// ============================================================================

module sw_node_capture #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG
) (
    input  logic clk,
    input  logic rst_n,
    input  logic capture,
    input  logic enabled,
    input  logic s2_capture,
    input  logic s3_invalidate,
    input  logic s3_capture,
    input  logic s3_enabled,
    input  logic capture_ack,
    input  logic clear_timeout,
    output logic req_capture,
    output logic busy,
    output logic timeout,
    output logic timeout_sticky,
    output logic unload_valid,
    output logic window
);

  localparam int unsigned TIMEOUT = CFG.ack_timeout;
  localparam int unsigned WAIT_W = $clog2(TIMEOUT + 1);

  typedef enum logic [1:0] {
    CAPTURE_IDLE,
    CAPTURE_ARM,
    CAPTURE_REQUEST,
    CAPTURE_RELEASE
  } capture_state_e;

  // --------------------------------------------------------------------------
  // Capture handshake
  // --------------------------------------------------------------------------

  capture_state_e              capture_state;
  logic           [WAIT_W-1:0] capture_wait;
  logic                        handshake_done;
  logic                        handshake_timeout;

  assign handshake_timeout = ((capture_state == CAPTURE_REQUEST) && !capture_ack ||
                              (capture_state == CAPTURE_RELEASE) && capture_ack) &&
      (capture_wait == WAIT_W'(TIMEOUT));
  assign handshake_done = (capture_state == CAPTURE_RELEASE) && !capture_ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_state <= CAPTURE_IDLE;
      capture_wait  <= '0;
      busy          <= 1'b0;
      timeout       <= 1'b0;
      req_capture   <= 1'b0;
    end else begin
      if (capture) timeout <= 1'b0;
      case (capture_state)
        CAPTURE_IDLE: begin
          if (capture && enabled) begin
            capture_state <= CAPTURE_ARM;
            busy          <= 1'b1;
          end
        end
        CAPTURE_ARM: begin
          if (s2_capture) begin
            capture_state <= CAPTURE_REQUEST;
            capture_wait  <= '0;
            req_capture   <= 1'b1;
          end
        end
        CAPTURE_REQUEST: begin
          if (capture_ack) begin
            capture_state <= CAPTURE_RELEASE;
            capture_wait  <= '0;
            req_capture   <= 1'b0;
          end else if (handshake_timeout) begin
            capture_state <= CAPTURE_IDLE;
            busy          <= 1'b0;
            timeout       <= 1'b1;
            req_capture   <= 1'b0;
          end else begin
            capture_wait <= capture_wait + 1'b1;
          end
        end
        default: begin
          if (handshake_done) begin
            capture_state <= CAPTURE_IDLE;
            busy          <= 1'b0;
          end else if (handshake_timeout) begin
            capture_state <= CAPTURE_IDLE;
            busy          <= 1'b0;
            timeout       <= 1'b1;
          end else begin
            capture_wait <= capture_wait + 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) timeout_sticky <= 1'b0;
    else if (handshake_timeout) timeout_sticky <= 1'b1;
    else if (clear_timeout) timeout_sticky <= 1'b0;
  end

  // Invalidate and a capture in a disabled node act in command order at
  // stage 3; a handshake always ends later, inside the capture window.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) unload_valid <= 1'b0;
    else if (s3_invalidate || (s3_capture && !s3_enabled)) unload_valid <= 1'b0;
    else if (handshake_timeout) unload_valid <= 1'b0;
    else if (handshake_done) unload_valid <= 1'b1;
  end

  assign window = capture_state inside {CAPTURE_REQUEST, CAPTURE_RELEASE};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_capture_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> capture_state == CAPTURE_IDLE);
  a_req_held_until_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      req_capture
  ) |-> $past(
      capture_ack
  ) || timeout);
  a_req_covered_by_busy :
  assert property (@(posedge clk) disable iff (!rst_n) req_capture |-> busy);
`endif

endmodule
