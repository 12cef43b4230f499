// =============================================================================
// tb_gsv_ram.sv : random test of the RAM wrappers
// =============================================================================

module tb_gsv_ram;

  localparam int CYCLES = 20000;

  logic clk = 0;
  always #1 clk = ~clk;

  int errors = 0;
  int checks = 0;

  // ---------------------------------------------------------------------------
  // Single-port RAMs, one per mapping
  // ---------------------------------------------------------------------------
  `define SP_CASE(NAME, D, W) \
    logic            NAME``_en; \
    logic            NAME``_we; \
    logic [$clog2(D)-1:0] NAME``_addr; \
    logic [W-1:0]    NAME``_wdata; \
    logic [W-1:0]    NAME``_rdata; \
    logic [W-1:0]    NAME``_model[D]; \
    logic [W-1:0]    NAME``_expect; \
    logic            NAME``_check = 0; \
    gsv_ram_sp #(.DEPTH(D), .WIDTH(W)) u_``NAME ( \
        .i_clk  (clk), \
        .i_en   (NAME``_en), \
        .i_we   (NAME``_we), \
        .i_addr (NAME``_addr), \
        .i_wdata(NAME``_wdata), \
        .o_rdata(NAME``_rdata)); \
    always @(posedge clk) begin \
      if (NAME``_check) begin \
        checks++; \
        if (NAME``_rdata !== NAME``_expect) begin \
          errors++; \
          $error("%s read %h expected %h", `"NAME`", NAME``_rdata, NAME``_expect); \
        end \
      end \
      NAME``_check <= 0; \
      if (NAME``_en && NAME``_we) NAME``_model[NAME``_addr] <= NAME``_wdata; \
      if (NAME``_en && !NAME``_we) begin \
        NAME``_check  <= 1; \
        NAME``_expect <= NAME``_model[NAME``_addr]; \
      end \
    end \
    initial begin \
      for (int i = 0; i < D; i++) NAME``_model[i] = '0; \
      NAME``_en = 0; \
      NAME``_we = 0; \
      NAME``_addr = '0; \
      NAME``_wdata = '0; \
      @(negedge clk); \
      for (int i = 0; i < D; i++) begin \
        NAME``_en = 1; NAME``_we = 1; NAME``_addr = i; NAME``_wdata = '0; \
        @(negedge clk); \
      end \
      repeat (CYCLES) begin \
        NAME``_en = ($urandom_range(3) != 0); \
        NAME``_we = $urandom_range(1); \
        NAME``_addr = $urandom_range(D - 1); \
        NAME``_wdata = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom}; \
        @(negedge clk); \
      end \
      NAME``_en = 0; \
    end

  `SP_CASE(sp_flop, 64, 16)
  `SP_CASE(sp_2048, 2048, 32)
  `SP_CASE(sp_tall, 4096, 20)
  `SP_CASE(sp_wide, 256, 300)
  `SP_CASE(sp_mid, 512, 40)
  `SP_CASE(sp_short, 32, 260)

  // ---------------------------------------------------------------------------
  // 1R1W RAMs, one per mapping
  // ---------------------------------------------------------------------------
  `define RF_CASE(NAME, D, W) \
    logic            NAME``_wen; \
    logic [$clog2(D)-1:0] NAME``_waddr; \
    logic [W-1:0]    NAME``_wdata; \
    logic            NAME``_ren; \
    logic [$clog2(D)-1:0] NAME``_raddr; \
    logic [W-1:0]    NAME``_rdata; \
    logic [W-1:0]    NAME``_model[D]; \
    logic [W-1:0]    NAME``_expect; \
    logic            NAME``_check = 0; \
    gsv_ram_1r1w #(.DEPTH(D), .WIDTH(W)) u_``NAME ( \
        .i_clk  (clk), \
        .i_wen  (NAME``_wen), \
        .i_waddr(NAME``_waddr), \
        .i_wdata(NAME``_wdata), \
        .i_ren  (NAME``_ren), \
        .i_raddr(NAME``_raddr), \
        .o_rdata(NAME``_rdata)); \
    always @(posedge clk) begin \
      if (NAME``_check) begin \
        checks++; \
        if (NAME``_rdata !== NAME``_expect) begin \
          errors++; \
          $error("%s read %h expected %h", `"NAME`", NAME``_rdata, NAME``_expect); \
        end \
      end \
      NAME``_check <= 0; \
      if (NAME``_wen) NAME``_model[NAME``_waddr] <= NAME``_wdata; \
      if (NAME``_ren) begin \
        NAME``_check  <= 1; \
        NAME``_expect <= NAME``_model[NAME``_raddr]; \
      end \
    end \
    initial begin \
      for (int i = 0; i < D; i++) NAME``_model[i] = '0; \
      NAME``_wen = 0; \
      NAME``_ren = 0; \
      NAME``_waddr = '0; \
      NAME``_raddr = '0; \
      NAME``_wdata = '0; \
      @(negedge clk); \
      for (int i = 0; i < D; i++) begin \
        NAME``_wen = 1; NAME``_waddr = i; NAME``_wdata = '0; \
        @(negedge clk); \
      end \
      repeat (CYCLES) begin \
        NAME``_wen = $urandom_range(1); \
        NAME``_ren = $urandom_range(1); \
        NAME``_waddr = $urandom_range(D - 1); \
        NAME``_raddr = ($urandom_range(3) == 0) ? NAME``_waddr : $urandom_range(D - 1); \
        NAME``_wdata = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom}; \
        @(negedge clk); \
      end \
      NAME``_wen = 0; \
      NAME``_ren = 0; \
    end

  `RF_CASE(rf_flop, 32, 64)
  `RF_CASE(rf_128, 128, 100)
  `RF_CASE(rf_deep, 512, 64)
  `RF_CASE(rf_64, 64, 130)
  `RF_CASE(rf_32, 32, 200)

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  initial begin
    repeat (CYCLES + 5000) @(posedge clk);
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    repeat (CYCLES + 20000) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
