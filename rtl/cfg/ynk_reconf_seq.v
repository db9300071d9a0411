// Reconfiguration sequencer
`include "ynk_defs.vh"

module ynk_reconf_seq (
    input wire clk,
    input wire rst_n,

    input wire                   start,
    input wire [           31:0] drain_timeout,
    input wire [`YNK_NUM_VC-1:0] idle_all,

    // Commit broadcast request
    output wire commit_req,
    input  wire commit_grant,

    output reg  [`YNK_NUM_VC-1:0] stop,
    output reg  [`YNK_NUM_VC-1:0] drain_prio,
    output wire                   busy,
    output reg                    done,
    output reg                    aborted,
    output reg  [            1:0] abort_step,
    output reg  [           31:0] cycles,
    output reg  [            3:0] epoch
);

  localparam VC = `YNK_NUM_VC;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DRAIN = 3'd1;
  localparam [2:0] ST_COMMIT = 3'd2;
  localparam [2:0] ST_SETTLE = 3'd3;

  // Stop and idle must cross the stop fan-out, the NIs and the idle AND tree
  localparam [3:0] SETTLE_CYCLES = 4'd8;
  localparam [3:0] IDLE_HOLD = 4'd8;
  localparam [1:0] STEP_LAST = 2'd3;

  localparam [VC-1:0] CLS_C_REQ = 1 << `YNK_CLS_C_REQ;
  localparam [VC-1:0] CLS_C_SNP = 1 << `YNK_CLS_C_SNP;
  localparam [VC-1:0] CLS_C_RSP = 1 << `YNK_CLS_C_RSP;
  localparam [VC-1:0] CLS_M_REQ = 1 << `YNK_CLS_M_REQ;
  localparam [VC-1:0] CLS_M_RSP = 1 << `YNK_CLS_M_RSP;

  reg [2:0] state_reg, state_next;
  reg [1:0] step_reg, step_next;
  reg [3:0] settle_reg, settle_next;
  reg [3:0] hold_reg, hold_next;
  reg [31:0] timer_reg, timer_next;
  reg [31:0] cycles_next;
  reg [VC-1:0] stop_next;
  reg [VC-1:0] prio_next;
  reg [3:0] epoch_next;
  reg done_next;
  reg aborted_next;
  reg [1:0] abort_step_next;

  // Classes stopped and awaited at each step
  reg [VC-1:0] step_classes;
  reg [VC-1:0] step_wait;
  always @(*) begin
    case (step_reg)
      2'd0: step_classes = CLS_C_SNP;
      2'd1: step_classes = CLS_M_REQ;
      default: step_classes = CLS_C_RSP | CLS_M_RSP;
    endcase
    case (step_reg)
      2'd0: step_wait = CLS_C_REQ;
      2'd1: step_wait = CLS_C_SNP;
      2'd2: step_wait = CLS_M_REQ;
      default: step_wait = {VC{1'b1}};
    endcase
  end

  wire step_idle = (idle_all & step_wait) == step_wait;
  wire timed_out = timer_reg >= drain_timeout;

  always @(*) begin
    state_next = state_reg;
    step_next = step_reg;
    settle_next = settle_reg;
    hold_next = hold_reg;
    timer_next = timer_reg;
    cycles_next = cycles;
    stop_next = stop;
    prio_next = drain_prio;
    epoch_next = epoch;
    done_next = 1'b0;
    aborted_next = 1'b0;
    abort_step_next = abort_step;
    if (state_reg != ST_IDLE) cycles_next = cycles + 32'd1;

    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next  = ST_DRAIN;
          step_next   = 2'd0;
          settle_next = 4'd0;
          hold_next   = 4'd0;
          timer_next  = 32'd0;
          cycles_next = 32'd0;
          stop_next   = CLS_C_REQ;
          prio_next   = CLS_C_REQ;
        end
      end

      ST_DRAIN: begin
        timer_next = timer_reg + 32'd1;
        if (settle_reg != SETTLE_CYCLES) settle_next = settle_reg + 4'd1;

        // Count consecutive idle cycles once the stop has settled
        if (settle_reg == SETTLE_CYCLES && step_idle) hold_next = hold_reg + 4'd1;
        else hold_next = 4'd0;

        if (timed_out) begin
          // Resume on the old configuration
          state_next = ST_IDLE;
          stop_next = {VC{1'b0}};
          prio_next = {VC{1'b0}};
          aborted_next = 1'b1;
          abort_step_next = step_reg;
          done_next = 1'b1;
        end else if (hold_reg == IDLE_HOLD - 4'd1 && step_idle) begin
          if (step_reg == STEP_LAST) begin
            state_next = ST_COMMIT;
            prio_next  = {VC{1'b0}};
          end else begin
            step_next   = step_reg + 2'd1;
            settle_next = 4'd0;
            hold_next   = 4'd0;
            timer_next  = 32'd0;
            stop_next   = stop | step_classes;
            prio_next   = step_classes;
          end
        end
      end

      ST_COMMIT: begin
        if (commit_grant) begin
          state_next  = ST_SETTLE;
          settle_next = 4'd0;
          epoch_next  = epoch + 4'd1;
        end
      end

      // Resume only after every node holds the new configuration
      ST_SETTLE: begin
        settle_next = settle_reg + 4'd1;
        if (settle_reg == SETTLE_CYCLES) begin
          state_next = ST_IDLE;
          stop_next  = {VC{1'b0}};
          done_next  = 1'b1;
        end
      end

      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      step_reg <= 2'd0;
      settle_reg <= 4'd0;
      hold_reg <= 4'd0;
      timer_reg <= 32'd0;
      cycles <= 32'd0;
      stop <= {VC{1'b0}};
      drain_prio <= {VC{1'b0}};
      epoch <= 4'd0;
      done <= 1'b0;
      aborted <= 1'b0;
      abort_step <= 2'd0;
    end else begin
      state_reg <= state_next;
      step_reg <= step_next;
      settle_reg <= settle_next;
      hold_reg <= hold_next;
      timer_reg <= timer_next;
      cycles <= cycles_next;
      stop <= stop_next;
      drain_prio <= prio_next;
      epoch <= epoch_next;
      done <= done_next;
      aborted <= aborted_next;
      abort_step <= abort_step_next;
    end
  end

  assign commit_req = state_reg == ST_COMMIT;
  assign busy = state_reg != ST_IDLE;

endmodule
