module bridge_fv (
    input logic                         tck_i,
    input logic                         clk_i,
    input logic                         trst_free,
    input logic                         rst_free,
    input logic                         launch_free,
    input logic                         write_free,
    input logic [                  1:0] wdata_free,
    input logic                         diag_free,
    input logic                         ack_free,
    input logic                         err_free,
    input logic [                  1:0] rdata_free,
    input logic [cmb_pkg::STATUS_W-1:0] status_free,
    input logic                         diag_word_free
);

  import cmb_pkg::*;

  localparam int unsigned CLOCK_LIMIT = 2;
  localparam int unsigned RESET_EDGES = 3;
  localparam int unsigned QUIET_EDGES = 8;
  localparam int unsigned AGE_LIMIT = 32;

  // reset model: both resets start low and each lasts RESET_EDGES edges of
  // both clocks. A new reset starts only after QUIET_EDGES edges of both
  // clocks with both resets released. The resets change on their own clock.
  logic rst_ni = 1'b0;
  logic trst_ni = 1'b0;
  logic [3:0] tck_quiet = '0;
  logic [3:0] clk_quiet = '0;
  logic [1:0] rst_tck_edges = '0;
  logic [1:0] rst_clk_edges = '0;
  logic [1:0] trst_tck_edges = '0;
  logic [1:0] trst_clk_edges = '0;
  logic quiet;

  assign quiet = (32'(tck_quiet) >= QUIET_EDGES) && (32'(clk_quiet) >= QUIET_EDGES);

  // with SHORT_RESET, rst_ni falls and rises at any engine edge after its first release
`ifdef SHORT_RESET
  localparam bit SHORT_RESETS = 1'b1;
`else
  localparam bit SHORT_RESETS = 1'b0;
`endif
  logic rst_released = 1'b0;

  always_ff @(posedge clk_i) begin
    clk_quiet <= (!rst_ni || !trst_ni) ? 4'd0 : (clk_quiet == 4'hF) ? clk_quiet : clk_quiet + 4'd1;
    rst_clk_edges <= rst_ni ? 2'd0 : (rst_clk_edges == 2'd3) ? rst_clk_edges : rst_clk_edges + 2'd1;
    trst_clk_edges <= trst_ni ? 2'd0 : (trst_clk_edges == 2'd3) ? trst_clk_edges : trst_clk_edges + 2'd1;
    if (rst_ni) rst_released <= 1'b1;
    if (SHORT_RESETS && rst_released) begin
      rst_ni <= rst_free;
    end else if (!rst_ni) begin
      rst_ni <= rst_free && 32'(rst_clk_edges) >= RESET_EDGES && 32'(rst_tck_edges) >= RESET_EDGES;
    end else begin
      rst_ni <= !(!rst_free && quiet);
    end
  end

  always_ff @(posedge tck_i) begin
    tck_quiet <= (!rst_ni || !trst_ni) ? 4'd0 : (tck_quiet == 4'hF) ? tck_quiet : tck_quiet + 4'd1;
    rst_tck_edges <= rst_ni ? 2'd0 : (rst_tck_edges == 2'd3) ? rst_tck_edges : rst_tck_edges + 2'd1;
    trst_tck_edges <= trst_ni ? 2'd0 : (trst_tck_edges == 2'd3) ? trst_tck_edges : trst_tck_edges + 2'd1;
    if (!trst_ni) begin
      trst_ni <= trst_free && 32'(trst_tck_edges) >= RESET_EDGES &&
          32'(trst_clk_edges) >= RESET_EDGES;
    end else begin
      trst_ni <= !(!trst_free && quiet);
    end
  end

  // tck-side stimulus, changing only at tck edges like the tap outputs
  logic                        launch;
  logic                        write;
  logic         [         9:0] addr;
  logic         [        31:0] wdata;
  logic                        diag_req;

  // engine-side stimulus and register file stand-in
  cmb_bus_req_t                bus_req;
  logic                        bus_ack;
  cmb_bus_rsp_t                bus_rsp;
  logic         [STATUS_W-1:0] status_word;
  logic         [  DIAG_W-1:0] diag_word;
  logic                        diag_bit;

  logic                        busy;
  logic                        acc_err;
  logic         [         9:0] last_addr;
  logic         [        31:0] rdata;
  logic                        target_ready;
  logic         [STATUS_W-1:0] status;
  logic                        diag_pending;
  logic         [  DIAG_W-1:0] diag;

  cmb_bridge u_dut (
      .tck_i         (tck_i),
      .trst_ni       (trst_ni),
      .launch_i      (launch),
      .write_i       (write),
      .addr_i        (addr),
      .wdata_i       (wdata),
      .busy_o        (busy),
      .acc_err_o     (acc_err),
      .last_addr_o   (last_addr),
      .rdata_o       (rdata),
      .target_ready_o(target_ready),
      .status_o      (status),
      .diag_req_i    (diag_req),
      .diag_pending_o(diag_pending),
      .diag_o        (diag),
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bus_req_o     (bus_req),
      .bus_ack_i     (bus_ack),
      .bus_rsp_i     (bus_rsp),
      .status_word_i (status_word),
      .diag_word_i   (diag_word)
  );

  // the launch count is carried in the address, so a stale access shows
  logic [9:0] launch_count = '0;

  always_ff @(posedge tck_i) begin
    launch <= launch_free;
    write <= write_free;
    wdata <= {30'b0, wdata_free};
    diag_req <= diag_free;
    if (u_dut.launch_ok) launch_count <= launch_count + 10'd1;
  end

  assign addr = launch_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_ack <= 1'b0;
    end else begin
`ifdef LIVE
      bus_ack <= bus_req.valid & ~bus_ack;
`else
      bus_ack <= bus_req.valid & ~bus_ack & ack_free;
`endif
    end
  end

  always_ff @(posedge clk_i) begin
    bus_rsp <= {err_free, 30'b0, rdata_free};
    status_word <= status_free;
    diag_bit <= diag_word_free;
  end

  assign diag_word = {DIAG_W{diag_bit}};

  // run_fail is tied to run_done and run_busy in every engine cycle, so a
  // snapshot mixed from two cycles breaks the relation
  always_comb begin
    assume (status_free[5] == (status_free[4] ^ status_free[3]));
  end

  // each crossing word toggles a flag when written, and the sampling domain
  // keeps the flag as of its own last edge, so a difference means a recent write
  logic fields_toggle = 1'b0;
  logic rsp_toggle = 1'b0;
  logic hold_toggle = 1'b0;
  logic diag_toggle = 1'b0;
  logic fields_seen = 1'b0;
  logic rsp_seen = 1'b0;
  logic hold_seen = 1'b0;
  logic diag_seen = 1'b0;
  logic rsp_write;

  assign rsp_write = rst_ni & bus_req.valid & bus_ack;

  always_ff @(posedge tck_i) begin
    if (trst_ni && u_dut.launch_ok) fields_toggle <= ~fields_toggle;
    rsp_seen  <= rsp_toggle;
    hold_seen <= hold_toggle;
    diag_seen <= diag_toggle;
  end

  always_ff @(posedge clk_i) begin
    if (rsp_write) rsp_toggle <= ~rsp_toggle;
    if (rst_ni && u_dut.eng_snap_load) hold_toggle <= ~hold_toggle;
    if (rst_ni && u_dut.eng_diag_load) diag_toggle <= ~diag_toggle;
    fields_seen <= fields_toggle;
  end

  // a crossing word is taken only when it was not written since the last edge
  // of the taking domain and is not written at the next edge of its own
  always_comb begin
    if (trst_ni && u_dut.snap_req_q && u_dut.snap_ack_sync) begin
      assert (!(rst_ni && u_dut.eng_snap_load) && hold_toggle == hold_seen);
    end
    if (trst_ni && u_dut.diag_req_q && u_dut.diag_ack_sync) begin
      assert (!(rst_ni && u_dut.eng_diag_load) && diag_toggle == diag_seen);
    end
    if (trst_ni && u_dut.respond) begin
      assert (!rsp_write && rsp_toggle == rsp_seen);
    end
    if (rst_ni && u_dut.eng_accept) begin
      assert (!(trst_ni && u_dut.launch_ok) && fields_toggle == fields_seen);
    end
  end

  // a snapshot with run_done set carries the run_fail of its own cycle
  always_comb begin
    assert (status[5] == (status[4] ^ status[3]));
    if (status[4]) assert (status[5] == ~status[3]);
  end

  // exactly once: a launch arms one perform, and a perform is always of the
  // most recent launch
  logic launch_parity = 1'b0;
  logic perform_parity = 1'b0;
  cmb_bus_rsp_t performed_rsp;
  logic perform;

  assign perform = rst_ni & bus_req.valid & bus_ack;

  always_ff @(posedge tck_i) begin
    if (u_dut.launch_ok) launch_parity <= ~perform_parity;
  end

  always_ff @(posedge clk_i) begin
    if (perform) begin
      perform_parity <= launch_parity;
      performed_rsp  <= bus_rsp;
    end
  end

  always_comb begin
    if (perform) begin
      assert (perform_parity != launch_parity);
      assert (bus_req.write == u_dut.write_q);
      assert (bus_req.addr == {u_dut.addr_q, 2'b00});
      assert (bus_req.wdata == u_dut.wdata_q);
    end
    if (trst_ni && u_dut.respond) begin
      assert (perform_parity == launch_parity);
      assert (u_dut.eng_rsp_q == performed_rsp);
    end
  end
  // an access in flight ends within a bound: answered, aborted or cut by
  // trst, given that neither clock runs more than CLOCK_LIMIT edges while the
  // other stands
  logic [5:0] age = '0;
  logic tck_toggle = 1'b0;
  logic clk_toggle = 1'b0;
  logic tck_seen = 1'b0;
  logic clk_seen = 1'b0;
  logic [2:0] tck_alone = '0;
  logic [2:0] clk_alone = '0;

  always_ff @(posedge tck_i) begin
    tck_toggle <= ~tck_toggle;
    clk_seen   <= clk_toggle;
    tck_alone  <= (clk_seen != clk_toggle) ? 3'd0 : tck_alone + 3'd1;
    if (!trst_ni || !u_dut.busy_q) age <= '0;
    else if (age != '1) age <= age + 6'd1;
  end

  always_ff @(posedge clk_i) begin
    clk_toggle <= ~clk_toggle;
    tck_seen   <= tck_toggle;
    clk_alone  <= (tck_seen != tck_toggle) ? 3'd0 : clk_alone + 3'd1;
  end

`ifdef LIVE
  always_comb begin
    assume (32'(tck_alone) < CLOCK_LIMIT);
    assume (32'(clk_alone) < CLOCK_LIMIT);
    assert (32'(age) < AGE_LIMIT);
  end
`endif

  // reachability
  always_comb begin
    cover (trst_ni && u_dut.respond && !u_dut.write_q);
    cover (trst_ni && u_dut.abort);
    cover (trst_ni && u_dut.snap_valid_q && status[4]);
    cover (trst_ni && u_dut.diag_copy);
  end

endmodule
