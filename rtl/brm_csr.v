`include "brm_defs.vh"

// The slang unused-port check is off for the whole module because of
// s_apb_pprot, since Verible cannot parse a pragma inside the port list.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on

// APB4 slave for the chip registers, the shared configuration and the
// registers of the six instances. Every transfer takes at least one wait
// state, so PREADY, PSLVERR and PRDATA all leave from flops. Configuration
// writes go to every instance at once and wait while a COMMIT is pending.
// Instance registers are reached over the register bus, and the transfer
// waits until the instance answers.
module brm_csr (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       presetn,
    input  wire [               15:0] s_apb_paddr,
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    // PPROT is accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,
    output wire                       irq,
    output wire [    `BRM_N_INST-1:0] m_reg_wr,
    output wire [    `BRM_N_INST-1:0] m_reg_rd,
    output wire [`BRM_REG_ADDR_W-1:0] m_reg_addr,
    output wire [               31:0] m_reg_wdata,
    output wire [                3:0] m_reg_strb,
    input  wire [ `BRM_N_INST*32-1:0] s_reg_rdata,
    input  wire [    `BRM_N_INST-1:0] s_reg_ready,
    input  wire [    `BRM_N_INST-1:0] s_reg_error,
    output wire                       m_commit_req,
    input  wire [    `BRM_N_INST-1:0] s_commit_ack,
    output wire [    `BRM_N_INST-1:0] m_soft_reset,
    output wire [    `BRM_N_INST-1:0] m_cnt_clear,
    input  wire [    `BRM_N_INST-1:0] ev_inst_flagged,
    input  wire                       ev_tm_error,
    input  wire                       ev_subst,
    input  wire                       ev_order_error,
    input  wire [                6:0] ev_discard_cnt,
    input  wire [    `BRM_N_INST-1:0] ev_jet_overflow,
    input  wire [    `BRM_N_INST-1:0] ev_tau_overflow
);

  localparam N_INST = `BRM_N_INST;
  localparam [3:0] LAST_INST_PAGE = `BRM_N_INST;
  localparam [31:0] CHIP_ID = 32'h4252_4D31;

  // Chip register words (byte address / 4)
  localparam [5:0] WORD_ID = 6'd0;
  localparam [5:0] WORD_COMMIT = 6'd1;
  localparam [5:0] WORD_SOFT_RESET = 6'd2;
  localparam [5:0] WORD_CNT_CLEAR = 6'd3;
  localparam [5:0] WORD_IRQ_STATUS = 6'd4;
  localparam [5:0] WORD_IRQ_MASK = 6'd5;
  localparam [5:0] WORD_TM_ERRORS = 6'd6;
  localparam [5:0] WORD_SUBSTITUTED = 6'd7;
  localparam [5:0] WORD_ORDER_ERRORS = 6'd8;
  localparam [5:0] WORD_DISCARDED = 6'd9;
  localparam [5:0] WORD_JET_OVERFLOW = 6'd10;
  localparam [5:0] WORD_JET_OVERFLOW_LAST = WORD_JET_OVERFLOW + `BRM_N_INST - 1;
  localparam [5:0] WORD_TAU_OVERFLOW = 6'd16;
  localparam [5:0] WORD_TAU_OVERFLOW_LAST = WORD_TAU_OVERFLOW + `BRM_N_INST - 1;

  // Configuration words, and weight table words past 0x300
  localparam [5:0] WORD_EP_WINDOW = 6'd2;
  localparam [5:0] WORD_DZ_CUT = 6'd4;
  localparam [5:0] WORD_PU_RMIN = 6'd9;
  localparam [5:0] WORD_PU_ALPHA0 = 6'd12;
  localparam [5:0] WORD_PU_ALPHA0_LAST = WORD_PU_ALPHA0 + `BRM_N_BANDS - 1;
  localparam [1:0] WORD_RES_THR_HIGH = 2'd1;
  localparam [5:0] WORD_JET_SEED = 6'd32;
  localparam [5:0] WORD_JET_CONE = 6'd33;
  localparam [5:0] WORD_TAU_SEED = 6'd34;
  localparam [5:0] WORD_TAU_ISO_REL = 6'd37;
  localparam [5:0] WEIGHT1_WORDS = (`BRM_N_BANDS - 2) * `BRM_PU_WT_N;

  // Instance register groups and their sizes in words
  localparam [3:0] GROUP_CHIP = 4'h0;
  localparam [3:0] GROUP_CONFIG = 4'h1;
  localparam [3:0] GROUP_WEIGHT0 = 4'h2;
  localparam [3:0] GROUP_WEIGHT1 = 4'h3;
  localparam [3:0] GROUP_MAIN = 4'h8;
  localparam [3:0] GROUP_LINK = 4'h9;
  localparam [3:0] GROUP_DROP = 4'hA;
  localparam [3:0] GROUP_SPY = 4'hC;
  localparam [5:0] MAIN_WORDS = 6'd4;
  localparam [5:0] SPY_WORDS = 6'd7;
  localparam [5:0] LINK_WORDS = 3 * `BRM_N_LINKS;
  localparam [5:0] DROP_WORDS = 3 * `BRM_N_REGIONS;

  // IRQ_STATUS bits
  localparam IRQ_W = 12;
  localparam IRQ_TM_ERROR = 8;
  localparam IRQ_ORDER_ERROR = 9;
  localparam IRQ_SUBST = 10;
  localparam IRQ_COMMIT = 11;
  localparam CHIP_CLEAR_BIT = 8;
  localparam [IRQ_W-1:0] IRQ_IMPLEMENTED = 12'hF3F;

  // Transfer states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_HOLD = 3'd1;
  localparam [2:0] ST_BUS_ISSUE = 3'd2;
  localparam [2:0] ST_BUS_WAIT = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  // Address decode
  wire [ 3:0] addr_page;
  wire [ 3:0] addr_group;
  wire [ 5:0] addr_word;
  wire        addr_aligned;
  wire        chip_page;
  wire        inst_page;
  wire [ 2:0] inst_index;
  wire        chip_hit;
  wire        chip_datapath;
  wire        config_word;
  wire        config_hit;
  wire        inst_hit;
  wire        inst_blocked;
  wire [31:0] byte_mask;

  assign addr_page = s_apb_paddr[15:12];
  assign addr_group = s_apb_paddr[11:8];
  assign addr_word = s_apb_paddr[7:2];
  assign addr_aligned = (s_apb_paddr[1:0] == 2'd0);
  assign chip_page = (addr_page == 4'd0);
  assign inst_page = (addr_page != 4'd0) && (addr_page <= LAST_INST_PAGE);
  assign inst_index = addr_page[2:0] - 3'd1;
  assign byte_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  assign chip_hit = chip_page && addr_aligned && (addr_group == GROUP_CHIP) &&
      (addr_word <= WORD_TAU_OVERFLOW_LAST);
  assign config_word = (addr_word <= WORD_EP_WINDOW) ||
      ((addr_word >= WORD_DZ_CUT) && (addr_word <= WORD_PU_RMIN)) ||
      ((addr_word >= WORD_PU_ALPHA0) && (addr_word <= WORD_PU_ALPHA0_LAST)) ||
      (addr_word[5:4] == WORD_RES_THR_HIGH) || (addr_word == WORD_JET_SEED) ||
      (addr_word == WORD_JET_CONE) ||
      ((addr_word >= WORD_TAU_SEED) && (addr_word <= WORD_TAU_ISO_REL));
  assign config_hit = chip_page && addr_aligned &&
      (((addr_group == GROUP_CONFIG) && config_word) || (addr_group == GROUP_WEIGHT0) ||
       ((addr_group == GROUP_WEIGHT1) && (addr_word < WEIGHT1_WORDS)));
  assign inst_hit = inst_page && addr_aligned &&
      (((addr_group == GROUP_MAIN) && (addr_word < MAIN_WORDS)) ||
       ((addr_group == GROUP_LINK) && (addr_word < LINK_WORDS)) ||
       ((addr_group == GROUP_DROP) && (addr_word < DROP_WORDS)) ||
       ((addr_group == GROUP_SPY) && (addr_word < SPY_WORDS)));

  // SOFT_RESET, CNT_CLEAR and the chip counters sit in the rst_n domain
  assign chip_datapath = (addr_word == WORD_SOFT_RESET) || (addr_word == WORD_CNT_CLEAR) ||
      (addr_word >= WORD_TM_ERRORS);

  reg [N_INST-1:0] soft_reset_reg;

  assign inst_blocked = !rst_n || soft_reset_reg[inst_index];

  // Transfer control
  reg  [2:0] state_reg;
  reg  [2:0] state_next;
  reg        pending_reg;
  wire       access_start;
  wire       refuse;
  wire       chip_write;
  wire       config_write;
  wire       config_issue;
  wire       bus_read;
  wire       bus_access;
  wire       inst_write;
  wire       bus_ready;
  wire       bus_error;
  wire       bus_abort;
  wire       bus_end;

  assign access_start = s_apb_psel && s_apb_penable && (state_reg == ST_IDLE);
  assign refuse = !(chip_hit || config_hit || inst_hit) ||
      (chip_hit && chip_datapath && !rst_n) || (inst_hit && inst_blocked);
  assign chip_write = access_start && !refuse && chip_hit && s_apb_pwrite;
  assign config_write = access_start && !refuse && config_hit && s_apb_pwrite;
  assign bus_read = access_start && !refuse && (config_hit || inst_hit) && !s_apb_pwrite;
  assign inst_write = access_start && !refuse && inst_hit && s_apb_pwrite;
  assign bus_access = bus_read || inst_write;

  // A reset of the instance ends a transfer that waits for it
  assign bus_abort = inst_hit && inst_blocked;
  assign bus_end = ((state_reg == ST_BUS_ISSUE) && bus_abort) ||
      ((state_reg == ST_BUS_WAIT) && (bus_ready || bus_abort));

  // A configuration write issues once no COMMIT is pending
  assign config_issue = (config_write && !pending_reg) || ((state_reg == ST_HOLD) && !pending_reg);

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (access_start) begin
          if (config_write && pending_reg) begin
            state_next = ST_HOLD;
          end else if (bus_access) begin
            state_next = ST_BUS_ISSUE;
          end else begin
            state_next = ST_DONE;
          end
        end
      end
      ST_HOLD: begin
        if (!pending_reg) begin
          state_next = ST_DONE;
        end
      end
      ST_BUS_ISSUE: state_next = bus_abort ? ST_DONE : ST_BUS_WAIT;
      ST_BUS_WAIT: begin
        if (bus_end) begin
          state_next = ST_DONE;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!presetn) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // Register bus
  reg [         N_INST-1:0] reg_wr_reg;
  reg [         N_INST-1:0] reg_rd_reg;
  reg [         N_INST-1:0] bus_select_reg;
  reg [`BRM_REG_ADDR_W-1:0] reg_addr_reg;
  reg [               31:0] reg_wdata_reg;
  reg [                3:0] reg_strb_reg;

  always @(posedge clk) begin
    if (!presetn) begin
      reg_wr_reg <= {N_INST{1'b0}};
      reg_rd_reg <= {N_INST{1'b0}};
    end else begin
      if (inst_write) begin
        reg_wr_reg <= {{(N_INST - 1) {1'b0}}, 1'b1} << inst_index;
      end else begin
        reg_wr_reg <= {N_INST{config_issue}};
      end
      if (bus_read) begin
        reg_rd_reg <= config_hit ? {{(N_INST - 1) {1'b0}}, 1'b1} :
            ({{(N_INST - 1) {1'b0}}, 1'b1} << inst_index);
      end else begin
        reg_rd_reg <= {N_INST{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (access_start) begin
      reg_addr_reg  <= s_apb_paddr[`BRM_REG_ADDR_W-1:0];
      reg_wdata_reg <= s_apb_pwdata;
      reg_strb_reg  <= s_apb_pstrb;
    end
    if (bus_access) begin
      bus_select_reg <= config_hit ? {{(N_INST - 1) {1'b0}}, 1'b1} :
          ({{(N_INST - 1) {1'b0}}, 1'b1} << inst_index);
    end
  end

  assign m_reg_wr    = reg_wr_reg;
  assign m_reg_rd    = reg_rd_reg;
  assign m_reg_addr  = reg_addr_reg;
  assign m_reg_wdata = reg_wdata_reg;
  assign m_reg_strb  = reg_strb_reg;

  // Commit
  wire commit_set;
  wire commit_done;

  assign commit_set = chip_write && (addr_word == WORD_COMMIT) && s_apb_pstrb[0] && s_apb_pwdata[0];
  assign commit_done = pending_reg && (&s_commit_ack);

  always @(posedge clk) begin
    if (!presetn) begin
      pending_reg <= 1'b0;
    end else if (pending_reg) begin
      pending_reg <= !commit_done;
    end else begin
      pending_reg <= commit_set;
    end
  end

  assign m_commit_req = pending_reg;

  // Soft reset and counter clears
  reg  [N_INST-1:0] cnt_clear_reg;
  reg               chip_clear_reg;
  wire              soft_reset_write;
  wire              cnt_clear_write;

  assign soft_reset_write = chip_write && (addr_word == WORD_SOFT_RESET) && s_apb_pstrb[0];
  assign cnt_clear_write  = chip_write && (addr_word == WORD_CNT_CLEAR);

  always @(posedge clk) begin
    if (!rst_n || !presetn) begin
      soft_reset_reg <= {N_INST{1'b0}};
    end else if (soft_reset_write) begin
      soft_reset_reg <= s_apb_pwdata[N_INST-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !presetn) begin
      cnt_clear_reg  <= {N_INST{1'b0}};
      chip_clear_reg <= 1'b0;
    end else begin
      cnt_clear_reg  <= cnt_clear_write ? (s_apb_pwdata[N_INST-1:0] & byte_mask[N_INST-1:0]) :
          {N_INST{1'b0}};
      chip_clear_reg <= cnt_clear_write && s_apb_pwdata[CHIP_CLEAR_BIT] &&
          byte_mask[CHIP_CLEAR_BIT];
    end
  end

  assign m_soft_reset = soft_reset_reg;
  assign m_cnt_clear  = cnt_clear_reg;

  // Interrupts
  reg  [IRQ_W-1:0] irq_status_reg;
  reg  [IRQ_W-1:0] irq_mask_reg;
  reg  [IRQ_W-1:0] irq_set;
  wire [IRQ_W-1:0] irq_clear;
  wire             status_write;
  wire             mask_write;

  assign status_write = chip_write && (addr_word == WORD_IRQ_STATUS);
  assign mask_write   = chip_write && (addr_word == WORD_IRQ_MASK);

  always @(*) begin
    irq_set                  = {IRQ_W{1'b0}};
    irq_set[N_INST-1:0]      = ev_inst_flagged;
    irq_set[IRQ_TM_ERROR]    = ev_tm_error;
    irq_set[IRQ_ORDER_ERROR] = ev_order_error;
    irq_set[IRQ_SUBST]       = ev_subst;
    irq_set[IRQ_COMMIT]      = commit_done;
  end

  assign irq_clear = status_write ? (s_apb_pwdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]) :
      {IRQ_W{1'b0}};

  // A new event wins over a clear in the same cycle, so none is lost
  always @(posedge clk) begin
    if (!presetn) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_mask_reg   <= {IRQ_W{1'b0}};
    end else begin
      irq_status_reg <= ((irq_status_reg & ~irq_clear) | irq_set) & IRQ_IMPLEMENTED;
      if (mask_write) begin
        irq_mask_reg <= ((irq_mask_reg & ~byte_mask[IRQ_W-1:0]) |
            (s_apb_pwdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0])) & IRQ_IMPLEMENTED;
      end
    end
  end

  assign irq = |(irq_status_reg & irq_mask_reg);

  // Chip counters
  wire [31:0] tm_errors_count;
  wire [31:0] substituted_count;
  wire [31:0] order_errors_count;
  wire [31:0] discarded_count;

  brm_counter #(
      .ADD_W(1)
  ) u_tm_errors (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(chip_clear_reg),
      .add  (ev_tm_error),
      .count(tm_errors_count)
  );

  brm_counter #(
      .ADD_W(1)
  ) u_substituted (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(chip_clear_reg),
      .add  (ev_subst),
      .count(substituted_count)
  );

  brm_counter #(
      .ADD_W(1)
  ) u_order_errors (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(chip_clear_reg),
      .add  (ev_order_error),
      .count(order_errors_count)
  );

  brm_counter #(
      .ADD_W(7)
  ) u_discarded (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(chip_clear_reg),
      .add  (ev_discard_cnt),
      .count(discarded_count)
  );

  // Jet overflow counters, one per output lane
  wire [32*N_INST-1:0] jet_overflow_count;
  wire [          5:0] jet_lane;

  assign jet_lane = addr_word - WORD_JET_OVERFLOW;

  genvar lane;
  generate
    for (lane = 0; lane < N_INST; lane = lane + 1) begin : g_jet_overflow
      brm_counter #(
          .ADD_W(1)
      ) u_count (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(chip_clear_reg),
          .add  (ev_jet_overflow[lane]),
          .count(jet_overflow_count[32*lane+:32])
      );
    end
  endgenerate

  // Tau overflow counters, one per output lane
  wire [32*N_INST-1:0] tau_overflow_count;
  wire [          5:0] tau_lane;

  assign tau_lane = addr_word - WORD_TAU_OVERFLOW;

  generate
    for (lane = 0; lane < N_INST; lane = lane + 1) begin : g_tau_overflow
      brm_counter #(
          .ADD_W(1)
      ) u_count (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(chip_clear_reg),
          .add  (ev_tau_overflow[lane]),
          .count(tau_overflow_count[32*lane+:32])
      );
    end
  endgenerate

  // Read data
  reg     [31:0] chip_rdata;
  reg     [31:0] bus_rdata;
  reg     [31:0] prdata_reg;
  reg            pready_reg;
  reg            pslverr_reg;
  integer        inst;

  always @(*) begin
    case (addr_word)
      WORD_ID:           chip_rdata = CHIP_ID;
      WORD_COMMIT:       chip_rdata = {31'd0, pending_reg};
      WORD_SOFT_RESET:   chip_rdata = {{(32 - N_INST) {1'b0}}, soft_reset_reg};
      WORD_IRQ_STATUS:   chip_rdata = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
      WORD_IRQ_MASK:     chip_rdata = {{(32 - IRQ_W) {1'b0}}, irq_mask_reg};
      WORD_TM_ERRORS:    chip_rdata = tm_errors_count;
      WORD_SUBSTITUTED:  chip_rdata = substituted_count;
      WORD_ORDER_ERRORS: chip_rdata = order_errors_count;
      WORD_DISCARDED:    chip_rdata = discarded_count;
      default: begin
        chip_rdata = 32'd0;
        if ((addr_word >= WORD_JET_OVERFLOW) && (addr_word <= WORD_JET_OVERFLOW_LAST)) begin
          chip_rdata = jet_overflow_count[32*jet_lane+:32];
        end
        if ((addr_word >= WORD_TAU_OVERFLOW) && (addr_word <= WORD_TAU_OVERFLOW_LAST)) begin
          chip_rdata = tau_overflow_count[32*tau_lane+:32];
        end
      end
    endcase
  end

  always @(*) begin
    bus_rdata = 32'd0;
    for (inst = 0; inst < N_INST; inst = inst + 1) begin
      bus_rdata = bus_rdata | (s_reg_rdata[32*inst+:32] & {32{bus_select_reg[inst]}});
    end
  end

  assign bus_ready = |(s_reg_ready & bus_select_reg);
  assign bus_error = |(s_reg_error & bus_select_reg);

  always @(posedge clk) begin
    if (!presetn) begin
      prdata_reg  <= 32'd0;
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
    end else begin
      pready_reg <= (state_next == ST_DONE);
      if (access_start) begin
        pslverr_reg <= refuse;
        prdata_reg  <= (chip_hit && !refuse && !s_apb_pwrite) ? chip_rdata : 32'd0;
      end else if (bus_end) begin
        pslverr_reg <= bus_abort || bus_error;
        prdata_reg  <= (bus_abort || bus_error || s_apb_pwrite) ? 32'd0 : bus_rdata;
      end else if (state_reg == ST_DONE) begin
        pslverr_reg <= 1'b0;
        prdata_reg  <= 32'd0;
      end
    end
  end

  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pready  = pready_reg;
  assign s_apb_pslverr = pslverr_reg;

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
