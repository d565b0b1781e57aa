`timescale 1ns / 1ps

module tb_gate;

  localparam integer LANES = 16;
  localparam integer DATA_W = 12;
  localparam integer OUT_W = 16;

  localparam integer MIN_CYCLES = 6000;
  localparam integer MIN_WORDS = 4000;
  localparam integer MIN_RESULT_WORDS = 200;
  localparam integer MIN_TRANSFERS = 300;

  reg                      clk = 1'b0;
  reg                      rst_n = 1'b0;
  reg                      valid = 1'b0;
  reg  [LANES*DATA_W-1:0]  data = 0;
  reg  [       LANES-1:0]  ovr = 0;
  reg                      psel = 1'b0;
  reg                      penable = 1'b0;
  reg                      pwrite = 1'b0;
  reg  [            11:0]  paddr = 0;
  reg  [            31:0]  pwdata = 0;
  reg  [             3:0]  pstrb = 0;
  wire                     o_valid;
  wire [ LANES*OUT_W-1:0]  o_data;
  wire [       LANES-1:0]  o_ovr;
  wire [            31:0]  o_prdata;
  wire                     o_pready;
  wire                     o_pslverr;
  wire                     o_irq;

  tic_top dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (valid),
      .i_data   (data),
      .i_ovr    (ovr),
      .o_valid  (o_valid),
      .o_data   (o_data),
      .o_ovr    (o_ovr),
      .i_psel   (psel),
      .i_penable(penable),
      .i_pwrite (pwrite),
      .i_paddr  (paddr),
      .i_pwdata (pwdata),
      .i_pstrb  (pstrb),
      .i_pprot  (3'b000),
      .o_prdata (o_prdata),
      .o_pready (o_pready),
      .o_pslverr(o_pslverr),
      .o_irq    (o_irq)
  );

  always #1.5 clk = ~clk;

  // one vector line per cycle: inputs, then the model's expected outputs
  integer fd;
  integer n;
  integer cycle;
  integer errors;
  integer x_errors;
  integer data_checks;
  integer result_checks;
  integer apb_checks;
  integer lane;
  reg [DATA_W-1:0] x;
  reg [OUT_W-1:0] y;
  reg [31:0] v_rst, v_valid, v_ovr, v_psel, v_penable, v_pwrite, v_paddr, v_pwdata, v_pstrb;
  reg [31:0] e_valid, e_known, e_result, e_ovr, e_done, e_err, e_prdata, e_mask;
  reg [LANES*OUT_W-1:0] e_data;
  reg seen_reset;

  task fail(input [8*48-1:0] what);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("cycle %0d: %0s", cycle, what);
    end
  endtask

  task unknown(input [8*48-1:0] what);
    begin
      x_errors = x_errors + 1;
      if (x_errors <= 20) $display("cycle %0d: %0s unknown", cycle, what);
    end
  endtask

  initial begin
    errors = 0;
    x_errors = 0;
    data_checks = 0;
    result_checks = 0;
    apb_checks = 0;
    cycle = 0;
    seen_reset = 1'b0;
    fd = $fopen("vectors.txt", "r");
    if (fd == 0) begin
      $display("FAIL: vectors.txt not found");
      $finish;
    end

    while (!$feof(fd)) begin
      n = $fscanf(fd, "%d %d %h", v_rst, v_valid, v_ovr);
      if (n == 3) begin
        for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
          n = $fscanf(fd, "%h", x);
          data[lane*DATA_W+:DATA_W] = x;
        end
        n = $fscanf(fd, "%d %d %d %h %h %h", v_psel, v_penable, v_pwrite, v_paddr, v_pwdata, v_pstrb);
        n = $fscanf(fd, "%d %d %d %h", e_valid, e_known, e_result, e_ovr);
        for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
          n = $fscanf(fd, "%h", y);
          e_data[lane*OUT_W+:OUT_W] = y;
        end
        n = $fscanf(fd, "%d %d %h %h", e_done, e_err, e_prdata, e_mask);
        if (n != 4) begin
          $display("FAIL: vector line %0d is incomplete", cycle);
          $finish;
        end

        // drive half a cycle before the edge, compare just before it
        rst_n   = v_rst[0];
        valid   = v_valid[0];
        ovr     = v_ovr[LANES-1:0];
        psel    = v_psel[0];
        penable = v_penable[0];
        pwrite  = v_pwrite[0];
        paddr   = v_paddr[11:0];
        pwdata  = v_pwdata;
        pstrb   = v_pstrb[3:0];
        #1.4;

        // control outputs from the first reset edge on
        if (seen_reset) begin
          if (^o_valid === 1'bx) unknown("o_valid");
          if (^o_ovr === 1'bx) unknown("o_ovr");
          if (^o_pready === 1'bx) unknown("o_pready");
          if (^o_pslverr === 1'bx) unknown("o_pslverr");
          if (^o_irq === 1'bx) unknown("o_irq");
          if (^o_prdata === 1'bx) unknown("o_prdata");
        end

        if (o_valid !== e_valid[0]) fail("o_valid differs from the model");
        if (o_ovr !== e_ovr[LANES-1:0]) fail("o_ovr differs from the model");
        if (e_known[0]) begin
          data_checks = data_checks + 1;
          if (e_result[0]) result_checks = result_checks + 1;
          if (o_data !== e_data) fail("o_data differs from the model");
        end
        if (o_pready !== e_done[0]) fail("o_pready differs from the model");
        if (e_done[0]) begin
          apb_checks = apb_checks + 1;
          if (o_pslverr !== e_err[0]) fail("o_pslverr differs from the model");
          if ((o_prdata & e_mask) !== (e_prdata & e_mask)) fail("o_prdata differs from the model");
        end
        @(posedge clk);
        #0.1;
        if (!rst_n) seen_reset = 1'b1;
        cycle = cycle + 1;
        if (cycle % 500 == 0) begin
          $display("cycle %0d, %0d mismatches, %0d unknown", cycle, errors, x_errors);
          $fflush;
        end
      end
    end
    $fclose(fd);

    if (!seen_reset || cycle < MIN_CYCLES) begin
      $display("FAIL: reset, %0d cycles and %0s reset", cycle, seen_reset ? "a" : "no");
    end else if (x_errors != 0) begin
      $display("FAIL: reset, %0d unknown control outputs after the reset edge", x_errors);
    end else begin
      $display("PASS: reset, every control output known in %0d cycles after the reset edge",
               cycle);
    end

    if (data_checks < MIN_WORDS || result_checks < MIN_RESULT_WORDS || apb_checks < MIN_TRANSFERS)
    begin
      $display("FAIL: traffic, too little checked (%0d words, %0d after a loop result, %0d %0s)",
               data_checks, result_checks, apb_checks, "transfers");
    end else if (errors != 0) begin
      $display("FAIL: traffic, %0d mismatches in %0d cycles", errors, cycle);
    end else begin
      $display("PASS: traffic, %0d words (%0d after a loop result) and %0d APB transfers %0s",
               data_checks, result_checks, apb_checks, "match the model");
    end
    $finish;
  end

endmodule
