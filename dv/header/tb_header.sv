`default_nettype none
// APB command bench of the register header check, one command per line of +commands
`include "brm_defs.vh"

module tb_header;

  localparam int N_INST = `BRM_N_INST;
  localparam int N_LINKS = `BRM_N_LINKS;
  localparam int N_OBJ = N_LINKS - 1;
  localparam int N_DROP = 3 * `BRM_N_REGIONS;
  localparam int DROP_W = `BRM_DROP_W;
  localparam int LATE_W = `BRM_LATE_W;
  localparam int DATA_W = `BRM_DATA_W;
  localparam logic [3:0] SPY_GROUP = 4'hC;
  localparam int TIMEOUT = 2000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Resets as brm_top builds them
  logic                      rst_n = 1'b0;
  logic                      presetn = 1'b0;
  wire                       cfg_rst_n = rst_n | presetn;
  wire  [        N_INST-1:0] soft_reset;
  wire  [        N_INST-1:0] inst_rst_n = {N_INST{rst_n}} & ~soft_reset;

  // APB
  logic [              15:0] paddr = '0;
  logic                      psel = 1'b0;
  logic                      penable = 1'b0;
  logic                      pwrite = 1'b0;
  logic [              31:0] pwdata = '0;
  wire  [              31:0] prdata;
  wire                       pready;
  wire                       pslverr;
  wire                       irq;

  // Register bus
  wire  [        N_INST-1:0] reg_wr;
  wire  [        N_INST-1:0] reg_rd;
  wire  [              11:0] reg_addr;
  wire  [              31:0] reg_wdata;
  wire  [               3:0] reg_strb;
  wire  [     N_INST*32-1:0] reg_rdata;
  wire  [        N_INST-1:0] reg_ready;
  wire  [        N_INST-1:0] reg_error;
  wire                       commit_req;
  wire  [        N_INST-1:0] commit_ack;
  wire  [        N_INST-1:0] cnt_clear;

  // Event strobes
  logic                      tm_error = 1'b0;
  logic                      subst = 1'b0;
  logic                      order_error = 1'b0;
  logic [               6:0] discard_cnt = '0;
  logic [        N_INST-1:0] jet_overflow = '0;
  logic [        N_INST-1:0] tau_overflow = '0;
  logic [        N_INST-1:0] flagged = '0;
  logic [        N_INST-1:0] event_start = '0;
  logic [        N_INST-1:0] overrun = '0;
  logic [        N_INST-1:0] link_valid = '0;
  logic [       N_LINKS-1:0] link_crc                                   [N_INST];
  logic [       N_LINKS-1:0] link_framing                               [N_INST];
  logic [       N_LINKS-1:0] link_id                                    [N_INST];
  logic [        N_INST-1:0] drops_valid = '0;
  logic [ N_DROP*DROP_W-1:0] drops                                      [N_INST];
  wire  [ N_DROP*LATE_W-1:0] no_late_drops = '0;
  logic [        N_INST-1:0] evt_valid = '0;
  logic [              31:0] evt_id = '0;

  // Live links, the same beat every cycle so that any captured row holds it.
  // Link k carries 0xA000_0000 + k in bits 63:32 and 0x5000_0000 + k in bits
  // 31:0, every link is valid and the odd links are last.
  logic [N_LINKS*DATA_W-1:0] live_tdata;
  logic [       N_LINKS-1:0] live_tlast;

  always_comb begin
    for (int k = 0; k < N_LINKS; k++) begin
      live_tdata[DATA_W*k+:DATA_W] = {32'hA000_0000 + 32'(k), 32'h5000_0000 + 32'(k)};
      live_tlast[k] = k[0];
    end
  end

  brm_csr u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .presetn        (presetn),
      .s_apb_paddr    (paddr),
      .s_apb_psel     (psel),
      .s_apb_penable  (penable),
      .s_apb_pwrite   (pwrite),
      .s_apb_pwdata   (pwdata),
      .s_apb_pstrb    (4'hF),
      .s_apb_pprot    (3'd0),
      .s_apb_prdata   (prdata),
      .s_apb_pready   (pready),
      .s_apb_pslverr  (pslverr),
      .irq            (irq),
      .m_reg_wr       (reg_wr),
      .m_reg_rd       (reg_rd),
      .m_reg_addr     (reg_addr),
      .m_reg_wdata    (reg_wdata),
      .m_reg_strb     (reg_strb),
      .s_reg_rdata    (reg_rdata),
      .s_reg_ready    (reg_ready),
      .s_reg_error    (reg_error),
      .m_commit_req   (commit_req),
      .s_commit_ack   (commit_ack),
      .m_soft_reset   (soft_reset),
      .m_cnt_clear    (cnt_clear),
      .ev_inst_flagged(flagged),
      .ev_tm_error    (tm_error),
      .ev_subst       (subst),
      .ev_order_error (order_error),
      .ev_discard_cnt (discard_cnt),
      .ev_jet_overflow(jet_overflow),
      .ev_tau_overflow(tau_overflow)
  );

  // Instance registers and spy, with the reset copies and bus split of brm_instance
  for (genvar i = 0; i < N_INST; i++) begin : g_inst
    wire                  spy_rst_n;
    wire                  regs_rst_n;
    wire                  regs_link_rst_n;
    wire                  spy_hit = (reg_addr[11:8] == SPY_GROUP);
    wire [          31:0] spy_rdata;
    wire                  spy_ready;
    wire [          31:0] regs_rdata;
    wire                  regs_ready;
    wire [`BRM_CFG_W-1:0] bank0;
    wire [`BRM_CFG_W-1:0] bank1;
    wire                  epoch;

    brm_reset_copy u_spy_reset (
        .clk    (clk),
        .s_rst_n(inst_rst_n[i]),
        .m_rst_n(spy_rst_n)
    );

    brm_reset_copy u_regs_reset (
        .clk    (clk),
        .s_rst_n(inst_rst_n[i]),
        .m_rst_n(regs_rst_n)
    );

    brm_reset_copy u_regs_link_reset (
        .clk    (clk),
        .s_rst_n(inst_rst_n[i]),
        .m_rst_n(regs_link_rst_n)
    );

    brm_spy u_spy (
        .clk              (clk),
        .rst_n            (spy_rst_n),
        .s_evt_valid      (evt_valid[i]),
        .s_evt_id         (evt_id),
        .s_evt_offset     (3'd0),
        .s_evt_advance    ('0),
        .s_axis_obj_tdata (live_tdata[N_OBJ*DATA_W-1:0]),
        .s_axis_obj_tvalid({N_OBJ{1'b1}}),
        .s_axis_obj_tlast (live_tlast[N_OBJ-1:0]),
        .s_axis_vtx_tdata (live_tdata[N_OBJ*DATA_W+:DATA_W]),
        .s_axis_vtx_tvalid(1'b1),
        .s_axis_vtx_tlast (live_tlast[N_OBJ]),
        .m_axis_obj_tdata (),
        .m_axis_obj_tvalid(),
        .m_axis_obj_tlast (),
        .m_axis_vtx_tdata (),
        .m_axis_vtx_tvalid(),
        .m_axis_vtx_tlast (),
        .rx_id            (32'd0),
        .m_rx_id          (),
        .out_start        (1'b0),
        .m_out_playback   (),
        .s_reg_wr         (reg_wr[i] && spy_hit),
        .s_reg_rd         (reg_rd[i] && spy_hit),
        .s_reg_addr       (reg_addr),
        .s_reg_wdata      (reg_wdata),
        .s_reg_strb       (reg_strb),
        .m_reg_rdata      (spy_rdata),
        .m_reg_ready      (spy_ready),
        .m_reg_error      (reg_error[i]),
        .cnt_clear        (cnt_clear[i])
    );

    brm_inst_regs u_inst_regs (
        .clk            (clk),
        .rst_n          (regs_rst_n),
        .link_rst_n     (regs_link_rst_n),
        .presetn        (presetn),
        .cfg_rst_n      (cfg_rst_n),
        .s_reg_wr       (reg_wr[i] && !spy_hit),
        .s_reg_rd       (reg_rd[i] && !spy_hit),
        .s_reg_addr     (reg_addr),
        .s_reg_wdata    (reg_wdata),
        .s_reg_strb     (reg_strb),
        .m_reg_rdata    (regs_rdata),
        .m_reg_ready    (regs_ready),
        .cfg_commit_req (commit_req),
        .m_commit_ack   (commit_ack[i]),
        .cnt_clear      (cnt_clear[i]),
        .cfg_epoch      (epoch),
        .cfg_bank0      (bank0),
        .cfg_bank1      (bank1),
        .cfg_jet0       (),
        .cfg_jet1       (),
        .cfg_tau0       (),
        .cfg_tau1       (),
        .ev_event       (event_start[i]),
        .ev_flagged     (flagged[i]),
        .ev_overrun     (overrun[i]),
        .ev_link_valid  (link_valid[i]),
        .ev_link_crc    (link_crc[i]),
        .ev_link_framing(link_framing[i]),
        .ev_link_id     (link_id[i]),
        .ev_drops_valid (drops_valid[i]),
        .ev_drops       (drops[i]),
        .ev_late_drops  (no_late_drops)
    );

    assign reg_rdata[32*i+:32] = spy_ready ? spy_rdata : regs_rdata;
    assign reg_ready[i] = spy_ready || regs_ready;
  end

  // Every input is driven on the falling edge, and APB results are sampled there
  task automatic apb(input bit write, input logic [15:0] address, input logic [31:0] data,
                     output logic [31:0] read_data, output bit error);
    int waited = 0;
    @(negedge clk);
    paddr   = address;
    pwrite  = write;
    pwdata  = data;
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(negedge clk);
      waited++;
      if (waited > TIMEOUT) $fatal(1, "no PREADY for address %h", address);
    end while (!pready);
    read_data = prdata;
    error     = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic strobe_end();
    @(negedge clk);
    tm_error     = 1'b0;
    subst        = 1'b0;
    order_error  = 1'b0;
    discard_cnt  = '0;
    jet_overflow = '0;
    tau_overflow = '0;
    flagged      = '0;
    event_start  = '0;
    overrun      = '0;
    link_valid   = '0;
    drops_valid  = '0;
    evt_valid    = '0;
    for (int i = 0; i < N_INST; i++) begin
      link_crc[i]     = '0;
      link_framing[i] = '0;
      link_id[i]      = '0;
      drops[i]        = '0;
    end
  endtask

  // Commands
  initial begin
    string        path;
    string        line;
    string        command;
    int           file;
    int           count = 0;
    logic  [31:0] first;
    logic  [31:0] second;
    logic  [31:0] read_data;
    bit           error;

    strobe_end();
    if (!$value$plusargs("commands=%s", path)) $fatal(1, "no +commands file");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);

    while ($fgets(
        line, file
    ) != 0) begin
      command = "";
      first   = '0;
      second  = '0;

      // $sscanf returns -1 in Verilator for a line with fewer fields than the
      // format, so an empty command name marks a blank line
      void'($sscanf(line, "%s %h %h", command, first, second));
      if (command.len() == 0) continue;
      count++;
      @(negedge clk);
      case (command)
        "reset": begin
          rst_n   = 1'b0;
          presetn = 1'b0;
          repeat (4) @(negedge clk);
          rst_n   = 1'b1;
          presetn = 1'b1;
          repeat (4) @(negedge clk);
          $display("reset");
        end
        "read": begin
          apb(1'b0, first[15:0], 32'd0, read_data, error);
          $display("read %h %h %0d", first[15:0], read_data, error);
        end
        "write": begin
          apb(1'b1, first[15:0], second, read_data, error);
          $display("write %h %0d", first[15:0], error);
        end
        "wait": begin
          repeat (first) @(negedge clk);
          $display("wait");
        end
        "tm_error": tm_error = 1'b1;
        "subst": subst = 1'b1;
        "order_error": order_error = 1'b1;
        "discard": discard_cnt = 7'd1;
        "jet_overflow": jet_overflow[first] = 1'b1;
        "tau_overflow": tau_overflow[first] = 1'b1;
        "flagged": flagged[first] = 1'b1;
        "event": event_start[first] = 1'b1;
        "overrun": overrun[first] = 1'b1;
        "link_crc": begin
          link_valid[first] = 1'b1;
          link_crc[first][second] = 1'b1;
        end
        "link_framing": begin
          link_valid[first] = 1'b1;
          link_framing[first][second] = 1'b1;
        end
        "link_id": begin
          link_valid[first] = 1'b1;
          link_id[first][second] = 1'b1;
        end
        // Drop counts come as 3 x region + type, as the regionizer sends them
        "drop": begin
          drops_valid[first] = 1'b1;
          drops[first][DROP_W*second+:DROP_W] = DROP_W'(1);
        end
        "start": begin
          evt_valid[first] = 1'b1;
          evt_id = second;
        end
        default: $fatal(1, "unknown command: %s", line);
      endcase
      if (command != "reset" && command != "read" && command != "write" && command != "wait") begin
        strobe_end();
        $display("%s", command);
      end
    end

    $display("DONE %0d commands", count);
    $finish;
  end

endmodule
`default_nettype wire
