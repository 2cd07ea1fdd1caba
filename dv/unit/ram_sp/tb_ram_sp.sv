`default_nettype none
// Unit test of brm_ram_sp in its macro shape (64 x 256) and as a flop array (24 x 12)
package tb_ram_sp_pkg;
  string macro_paths[$];
endpackage

// Every fakeram7_64x256 that elaborates records its path
module tb_ram_sp_macro_tag;
  initial tb_ram_sp_pkg::macro_paths.push_back($sformatf("%m"));
endmodule

bind fakeram7_64x256 tb_ram_sp_macro_tag u_tag ();

module tb_ram_sp;

  localparam int OPS = 4000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Macro shape
  logic         big_ce;
  logic         big_we;
  logic [  5:0] big_addr;
  logic [255:0] big_wdata;
  wire  [255:0] big_rdata;
  logic [255:0] big_mem   [64];

  brm_ram_sp #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_big (
      .clk  (clk),
      .ce   (big_ce),
      .we   (big_we),
      .addr (big_addr),
      .wdata(big_wdata),
      .rdata(big_rdata)
  );

  // Flop-array shape
  logic        small_ce;
  logic        small_we;
  logic [ 4:0] small_addr;
  logic [11:0] small_wdata;
  wire  [11:0] small_rdata;
  logic [11:0] small_mem   [24];

  brm_ram_sp #(
      .DEPTH(24),
      .WIDTH(12)
  ) u_small (
      .clk  (clk),
      .ce   (small_ce),
      .we   (small_we),
      .addr (small_addr),
      .wdata(small_wdata),
      .rdata(small_rdata)
  );

  initial begin
    repeat (4 * OPS + 1000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  int reads;

  function automatic bit contains(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    logic         big_read;
    logic         small_read;
    logic [255:0] big_expect;
    logic [ 11:0] small_expect;
    void'($urandom(32'd77));
    reads = 0;
    {big_ce, big_we, small_ce, small_we} = '0;
    big_addr = '0;
    big_wdata = '0;
    small_addr = '0;
    small_wdata = '0;
    @(negedge clk);

    // Fill both, so every later read has a known value
    for (int a = 0; a < 64; a++) begin
      big_ce = 1'b1;
      big_we = 1'b1;
      big_addr = 6'(a);
      big_wdata = {8{$urandom}};
      big_mem[a] = big_wdata;
      if (a < 24) begin
        small_ce = 1'b1;
        small_we = 1'b1;
        small_addr = 5'(a);
        small_wdata = 12'($urandom);
        small_mem[a] = small_wdata;
      end else small_ce = 1'b0;
      @(negedge clk);
    end

    // Random reads, writes and idle cycles
    for (int n = 0; n < OPS; n++) begin
      big_ce = ($urandom % 4) != 0;
      big_we = $urandom % 2;
      big_addr = 6'($urandom);
      big_wdata = {8{$urandom}};
      big_read = big_ce && !big_we;
      big_expect = big_mem[big_addr];
      if (big_ce && big_we) big_mem[big_addr] = big_wdata;

      small_ce = ($urandom % 4) != 0;
      small_we = $urandom % 2;
      small_addr = 5'($urandom % 24);
      small_wdata = 12'($urandom);
      small_read = small_ce && !small_we;
      small_expect = small_mem[small_addr];
      if (small_ce && small_we) small_mem[small_addr] = small_wdata;

      @(negedge clk);
      if (big_read) begin
        reads++;
        if (big_rdata !== big_expect)
          $fatal(
              1, "64x256 read addr %0d: expected %h, observed %h", big_addr, big_expect, big_rdata
          );
      end
      if (small_read) begin
        reads++;
        if (small_rdata !== small_expect)
          $fatal(
              1,
              "24x12 read addr %0d: expected %h, observed %h",
              small_addr,
              small_expect,
              small_rdata
          );
      end
    end

    // The 64 x 256 shape must be the platform macro, since the flow refuses a
    // memory of that size left to synthesis, and the 24 x 12 shape must not be
    if (tb_ram_sp_pkg::macro_paths.size() != 1 ||
        !contains(tb_ram_sp_pkg::macro_paths[0], "u_big.g_macro.u_macro"))
      $fatal(1, "expected one fakeram7_64x256, in u_big, found %p", tb_ram_sp_pkg::macro_paths);

    $display("TEST PASSED %0d reads checked over %0d cycles, one macro", reads, OPS);
    $finish;
  end

endmodule
`default_nettype wire
