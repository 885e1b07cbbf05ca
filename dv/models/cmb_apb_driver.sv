module cmb_apb_driver (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        psel_o,
    output logic        penable_o,
    output logic        pwrite_o,
    output logic [11:0] paddr_o,
    output logic [31:0] pwdata_o,
    output logic [ 3:0] pstrb_o,
    output logic [ 2:0] pprot_o,
    input  logic [31:0] prdata_i,
    input  logic        pready_i,
    input  logic        pslverr_i
);

  localparam int unsigned TIMEOUT_CYCLES = 64;

  bit busy;
  int unsigned num_transfers;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // The setup phase is driven at once, so a call made at a clock edge is
  // sampled at the next one. Back-to-back calls keep psel_o high.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int unsigned wait_cycles;
    wait (!busy);
    busy = 1'b1;
    if (rst_ni !== 1'b1) wait (rst_ni === 1'b1);

    // setup
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= write ? wdata : '0;
    pstrb_o <= write ? strb : '0;
    pprot_o <= '0;
    @(posedge clk_i);

    // access
    penable_o <= 1'b1;
    rdata = '0;
    err = 1'b1;
    wait_cycles = 0;
    forever begin
      @(posedge clk_i);
      if (rst_ni !== 1'b1) begin
        $display("%m: transfer to %h ended by reset at %0t", addr, $time);
        break;
      end
      if (pready_i === 1'b1) begin
        rdata = prdata_i;
        err   = pslverr_i;
        if ($isunknown(pslverr_i)) $error("%m: pslverr is unknown at %0t", $time);
        if (!write && $isunknown(prdata_i)) $error("%m: prdata is unknown at %0t", $time);
        break;
      end
      if (pready_i !== 1'b0) $error("%m: pready is unknown at %0t", $time);
      wait_cycles++;
      if (wait_cycles == TIMEOUT_CYCLES) begin
        $error("%m: no pready within %0d cycles for %h at %0t", TIMEOUT_CYCLES, addr, $time);
        break;
      end
    end

    psel_o <= 1'b0;
    penable_o <= 1'b0;
    num_transfers++;
    busy = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    transfer(1'b1, addr, data, 4'hf, unused, err);
  endtask

  task automatic write_strb(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output bit err);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    transfer(1'b0, addr, '0, 4'h0, data, err);
  endtask

  function automatic int unsigned transfers();
    return num_transfers;
  endfunction

endmodule
