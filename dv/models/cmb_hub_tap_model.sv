module cmb_hub_tap_model #(
    parameter int unsigned IR_LEN = 4,
    parameter logic [31:0] IDCODE = 32'h1cb0_0001,
    parameter int unsigned DR_LEN = 8,
    parameter logic [IR_LEN-1:0] IDCODE_CODE = IR_LEN'(1),
    parameter logic [IR_LEN-1:0] DR_CODE = IR_LEN'(2),
    parameter logic [IR_LEN-1:0] IR_CAPTURE = IR_LEN'(5),
    parameter logic [DR_LEN-1:0] DR_RESET = '0
) (
    input  logic tck_i,
    input  logic trst_ni,
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o,
    output logic tdo_oe_o,

    // set by the testbench while the hub must hold this port parked
    input  logic parked_i,

    output logic [3:0]  state_o,
    output logic [IR_LEN-1:0] ir_o,
    output int unsigned resets_o,
    output int unsigned errors_o
);

  // state codes shared with the scan model
  typedef enum logic [3:0] {
    TEST_LOGIC_RESET = 4'd0,
    RUN_TEST_IDLE    = 4'd1,
    SELECT_DR        = 4'd2,
    CAPTURE_DR       = 4'd3,
    SHIFT_DR         = 4'd4,
    EXIT1_DR         = 4'd5,
    PAUSE_DR         = 4'd6,
    EXIT2_DR         = 4'd7,
    UPDATE_DR        = 4'd8,
    SELECT_IR        = 4'd9,
    CAPTURE_IR       = 4'd10,
    SHIFT_IR         = 4'd11,
    EXIT1_IR         = 4'd12,
    PAUSE_IR         = 4'd13,
    EXIT2_IR         = 4'd14,
    UPDATE_IR        = 4'd15
  } tap_state_e;

  localparam int unsigned MAX_REPORTS = 8;

  tap_state_e state_q;
  tap_state_e state_d;
  logic [IR_LEN-1:0] ir_shift_q;
  logic [IR_LEN-1:0] ir_q;
  logic [31:0] id_shift_q;
  logic bypass_q;
  logic [DR_LEN-1:0] dr_shift_q;
  logic [DR_LEN-1:0] dr_q;

  int unsigned resets_q = 0;
  int unsigned errors_q = 0;

  assign state_o = state_q;
  assign ir_o = ir_q;
  assign resets_o = resets_q;
  assign errors_o = errors_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      TEST_LOGIC_RESET: state_d = tms_i ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    state_d = tms_i ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR:        state_d = tms_i ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR:       state_d = tms_i ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         state_d = tms_i ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         state_d = tms_i ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         state_d = tms_i ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         state_d = tms_i ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        state_d = tms_i ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR:        state_d = tms_i ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       state_d = tms_i ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         state_d = tms_i ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         state_d = tms_i ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         state_d = tms_i ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         state_d = tms_i ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:        state_d = tms_i ? SELECT_DR : RUN_TEST_IDLE;
      default:          state_d = TEST_LOGIC_RESET;
    endcase
  end

  wire sel_idcode = ir_q == IDCODE_CODE;
  wire sel_data = ir_q == DR_CODE;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      state_q <= TEST_LOGIC_RESET;
      ir_shift_q <= '0;
      ir_q <= IDCODE_CODE;
      id_shift_q <= '0;
      bypass_q <= 1'b0;
      dr_shift_q <= '0;
      dr_q <= DR_RESET;
    end else begin
      state_q <= state_d;
      unique case (state_q)
        TEST_LOGIC_RESET: begin
          ir_q <= IDCODE_CODE;
          dr_q <= DR_RESET;
        end
        CAPTURE_IR: ir_shift_q <= IR_CAPTURE;
        SHIFT_IR: ir_shift_q <= {tdi_i, ir_shift_q[IR_LEN-1:1]};
        UPDATE_IR: ir_q <= ir_shift_q;
        CAPTURE_DR: begin
          if (sel_idcode) id_shift_q <= IDCODE;
          else if (sel_data) dr_shift_q <= dr_q;
          else bypass_q <= 1'b0;
        end
        SHIFT_DR: begin
          if (sel_idcode) id_shift_q <= {tdi_i, id_shift_q[31:1]};
          else if (sel_data) dr_shift_q <= dr_shift_q >> 1 | DR_LEN'(tdi_i) << (DR_LEN - 1);
          else bypass_q <= tdi_i;
        end
        UPDATE_DR: if (sel_data) dr_q <= dr_shift_q;
        default: ;
      endcase
    end
  end

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tdo_o <= 1'b0;
      tdo_oe_o <= 1'b0;
    end else begin
      tdo_oe_o <= state_q == SHIFT_IR || state_q == SHIFT_DR;
      if (state_q == SHIFT_IR) tdo_o <= ir_shift_q[0];
      else if (state_q == SHIFT_DR && sel_idcode) tdo_o <= id_shift_q[0];
      else if (state_q == SHIFT_DR && sel_data) tdo_o <= dr_shift_q[0];
      else if (state_q == SHIFT_DR) tdo_o <= bypass_q;
      else tdo_o <= 1'b0;
    end
  end

  // TRST assertions seen, so the testbench can check that a port was reset
  always @(negedge trst_ni) resets_q <= resets_q + 1;

  function automatic void report(input string what);
    if (errors_q < MAX_REPORTS) $error("%m: %s at %0t", what, $time);
    errors_q++;
  endfunction

  // A parked TAP is either in reset or steps from Test-Logic-Reset or
  // Run-Test/Idle into Run-Test/Idle. The first step after TRST rises is the
  // only one that starts from Test-Logic-Reset.
  always @(posedge tck_i) begin
    if (trst_ni === 1'b1) begin
      if ($isunknown(tms_i)) report("TMS unknown");
      if (parked_i === 1'b1) begin
        if (tms_i !== 1'b0) report("TMS high while parked");
        else if (state_q != RUN_TEST_IDLE && state_q != TEST_LOGIC_RESET)
          report($sformatf("parked in state %0d", state_q));
      end
    end
  end

endmodule
