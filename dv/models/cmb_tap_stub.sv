module cmb_tap_stub #(
    parameter logic [31:0] IDCODE = 32'h1cb0_0001
) (
    input  logic tck_i,
    input  logic trst_ni,
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o,
    output logic tdo_oe_o
);

  localparam logic [3:0] IR_IDCODE = 4'b0001;
  localparam logic [3:0] IR_CAPTURE = 4'b0101;

  typedef enum logic [3:0] {
    TEST_LOGIC_RESET,
    RUN_TEST_IDLE,
    SELECT_DR,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SELECT_IR,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } tap_state_e;

  tap_state_e state_q;
  tap_state_e state_d;
  logic [3:0] ir_shift_q;
  logic [3:0] ir_q;
  logic [31:0] dr_shift_q;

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

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      state_q <= TEST_LOGIC_RESET;
      ir_shift_q <= '0;
      ir_q <= IR_IDCODE;
      dr_shift_q <= '0;
    end else begin
      state_q <= state_d;
      case (state_q)
        TEST_LOGIC_RESET: ir_q <= IR_IDCODE;
        CAPTURE_IR: ir_shift_q <= IR_CAPTURE;
        SHIFT_IR: ir_shift_q <= {tdi_i, ir_shift_q[3:1]};
        UPDATE_IR: ir_q <= ir_shift_q;
        CAPTURE_DR: dr_shift_q <= (ir_q == IR_IDCODE) ? IDCODE : '0;
        SHIFT_DR: begin
          if (ir_q == IR_IDCODE) dr_shift_q <= {tdi_i, dr_shift_q[31:1]};
          else dr_shift_q[0] <= tdi_i;
        end
        default: ;
      endcase
    end
  end

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tdo_o <= 1'b0;
      tdo_oe_o <= 1'b0;
    end else begin
      tdo_o <= (state_q == SHIFT_IR) ? ir_shift_q[0] : dr_shift_q[0];
      tdo_oe_o <= state_q == SHIFT_IR || state_q == SHIFT_DR;
    end
  end

endmodule
