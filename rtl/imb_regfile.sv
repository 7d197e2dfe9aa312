module imb_regfile
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // apb
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,
    output logic                    irq_o,

    // ingest
    output logic regfile_ingest_enable_o,
    output logic regfile_ingest_flush_o,

    // code store
    output cfg_req_t      regfile_store_cfg_req_o,
    input  cfg_rsp_t      store_regfile_cfg_rsp_i,
    output logic          regfile_store_commit_o,
    input  store_status_t store_regfile_status_i,

    // status sources
    input ingest_event_t ingest_regfile_event_i,
    input logic          core_regfile_busy_i,
    input stats_event_t  decision_regfile_event_i,

    // statistics
    output logic            regfile_stats_snapshot_o,
    output logic            regfile_stats_clear_o,
    input  stats_snapshot_t stats_regfile_snapshot_i
);

  localparam int unsigned IRQ_W = 6;
  localparam int unsigned IRQ_COMMIT_DONE = 0;
  localparam int unsigned IRQ_COMMIT_ERROR = 1;
  localparam int unsigned IRQ_FRAME_ERROR = 2;
  localparam int unsigned IRQ_TAG_GAP = 3;
  localparam int unsigned IRQ_TIMEOUT = 4;
  localparam int unsigned IRQ_OVERRUN = 5;

  localparam int unsigned CMD_COMMIT = 0;
  localparam int unsigned CMD_FLUSH = 1;
  localparam int unsigned CMD_SNAPSHOT = 2;
  localparam int unsigned CMD_CLEAR = 3;

  localparam int unsigned STAT_INDEX_W = $clog2(STAT_COUNTERS);
  localparam int unsigned HIST_INDEX_W = $clog2(HIST_BINS);
  localparam logic [APB_ADDR_W-1:0] STAT_LAST = REG_STAT_BASE + APB_ADDR_W'(4 * (STAT_COUNTERS - 1));
  localparam logic [APB_ADDR_W-1:0] HIST_LAST = REG_HIST_BASE + APB_ADDR_W'(4 * (HIST_BINS - 1));
  localparam int unsigned ERASED_HIST_INDEX_W = $clog2(ERASED_HIST_BINS);
  localparam logic [APB_ADDR_W-1:0] ERASED_HIST_LAST =
      REG_ERASED_HIST_BASE + APB_ADDR_W'(4 * (ERASED_HIST_BINS - 1));

  typedef struct packed {
    logic core_busy;
    logic ingest_busy;
    logic active_bank;
    logic commit_busy;
    logic configured;
  } status_reg_t;

  logic                                      ctrl_enable_q;
  logic        [            IRQ_W-1:0]       irq_status_q;
  logic        [            IRQ_W-1:0]       irq_status_d;
  logic        [            IRQ_W-1:0]       irq_set;
  logic        [            IRQ_W-1:0]       irq_clear;
  logic        [            IRQ_W-1:0]       irq_enable_q;
  logic                                      irq_q;
  logic                                      commit_q;
  logic                                      flush_q;
  logic                                      snapshot_q;
  logic                                      clear_q;
  logic                                      pready_q;
  logic                                      pslverr_q;
  logic        [       APB_DATA_W-1:0]       prdata_q;

  logic                                      apb_setup;
  logic                                      apb_access;
  logic                                      addr_local;
  logic                                      addr_osd_hist;
  logic                                      addr_aligned;
  logic                                      local_setup;
  logic                                      local_write_setup;
  logic                                      local_read_access;
  logic                                      local_respond;
  logic                                      local_write;
  logic                                      local_hit;
  logic                                      local_read_only;
  logic                                      local_error;
  logic        [       APB_DATA_W-1:0]       local_rdata;
  logic        [       APB_DATA_W-1:0]       prdata_d;
  logic                                      commit_busy;
  logic                                      cmd_commit_bit;
  logic                                      cfg_fire;
  status_reg_t                               status_reg;
  logic        [(1<<STAT_INDEX_W)-1:0][31:0] stat_words;
  logic        [     STAT_INDEX_W-1:0]       stat_index;
  logic        [     HIST_INDEX_W-1:0]       hist_index;

  logic                                      cfg_refuse;
  logic                                      write_ctrl;
  logic                                      write_cmd;
  logic                                      write_irq_status;
  logic                                      write_irq_enable;
  logic                                      cmd_en;

  // apb phases
  assign apb_setup = psel_i && !penable_i;
  assign apb_access = psel_i && penable_i;
  assign addr_aligned = (paddr_i[1:0] == 2'b00);

  // The OSD histograms sit above the configuration space but are served here,
  // misaligned addresses of their range included, as below 0x100.
  assign addr_osd_hist = (paddr_i[APB_ADDR_W-1:7] == REG_OSD_CONF_HIST_BASE[APB_ADDR_W-1:7]);
  assign addr_local = (paddr_i < REG_CFG_GEOMETRY) || addr_osd_hist;
  assign local_setup = apb_setup && addr_local;

  // Local writes answer from the setup phase. Local reads wait one cycle and
  // take their data in the first access cycle, so that no APB input reaches
  // prdata_o and a read right after a command write already sees its effect.
  assign local_write_setup = local_setup && pwrite_i;
  assign local_read_access = apb_access && addr_local && !pwrite_i && !pready_q;
  assign local_respond = local_write_setup || local_read_access;

  // A commit pulse still on its way to the code store counts as busy, so a
  // back-to-back commit or configuration write cannot slip in before the
  // store raises its own busy flag.
  assign commit_busy = store_regfile_status_i.busy || commit_q;
  assign cmd_commit_bit = pwdata_i[CMD_COMMIT] && pstrb_i[0];

  // status
  assign status_reg.configured = store_regfile_status_i.configured;
  assign status_reg.commit_busy = commit_busy;
  assign status_reg.active_bank = store_regfile_status_i.active_bank;
  assign status_reg.ingest_busy = ingest_regfile_event_i.busy;
  assign status_reg.core_busy = core_regfile_busy_i;

  // statistics views
  assign stat_words[0] = stats_regfile_snapshot_i.decisions;
  assign stat_words[1] = stats_regfile_snapshot_i.accepts;
  assign stat_words[2] = stats_regfile_snapshot_i.converged;
  assign stat_words[3] = stats_regfile_snapshot_i.frame_errors;
  assign stat_words[4] = stats_regfile_snapshot_i.timeouts;
  assign stat_words[5] = stats_regfile_snapshot_i.tag_gaps;

  // spare entries past the last counter read as zero
  for (genvar index = STAT_COUNTERS; index < (1 << STAT_INDEX_W); index++) begin : g_stat_spare
    assign stat_words[index] = '0;
  end
  assign stat_index = paddr_i[2+:STAT_INDEX_W];
  assign hist_index = paddr_i[2+:HIST_INDEX_W];

  // local decode
  always_comb begin
    local_hit = addr_aligned;
    local_read_only = 1'b0;
    local_rdata = '0;
    if (paddr_i == REG_ID) begin
      local_read_only = 1'b1;
      local_rdata = ID_VALUE;
    end else if (paddr_i == REG_CTRL) begin
      local_rdata[0] = ctrl_enable_q;
    end else if (paddr_i == REG_CMD) begin
      local_rdata = '0;
    end else if (paddr_i == REG_STATUS) begin
      local_read_only = 1'b1;
      local_rdata[$bits(status_reg_t)-1:0] = status_reg;
    end else if (paddr_i == REG_IRQ_STATUS) begin
      local_rdata[IRQ_W-1:0] = irq_status_q;
    end else if (paddr_i == REG_IRQ_ENABLE) begin
      local_rdata[IRQ_W-1:0] = irq_enable_q;
    end else if (paddr_i == REG_COMMIT_ERROR) begin
      local_read_only = 1'b1;
      local_rdata[CERR_W-1:0] = store_regfile_status_i.error_code;
    end else if ((paddr_i >= REG_STAT_BASE) && (paddr_i <= STAT_LAST)) begin
      local_read_only = 1'b1;
      local_rdata = stat_words[stat_index];
    end else if ((paddr_i >= REG_HIST_BASE) && (paddr_i <= HIST_LAST)) begin
      local_read_only = 1'b1;
      local_rdata = stats_regfile_snapshot_i.hist[hist_index];
    end else if (paddr_i == REG_STAT_WINDOWS) begin
      local_read_only = 1'b1;
      local_rdata = stats_regfile_snapshot_i.windows;
    end else if (paddr_i == REG_STAT_OVERRUNS) begin
      local_read_only = 1'b1;
      local_rdata = stats_regfile_snapshot_i.overruns;
    end else if (paddr_i == REG_STAT_OSD_RUNS) begin
      local_read_only = 1'b1;
      local_rdata = stats_regfile_snapshot_i.osd_runs;
    end else if (paddr_i == REG_STAT_OSD_SOLVED) begin
      local_read_only = 1'b1;
      local_rdata = stats_regfile_snapshot_i.osd_solved;
    end else if (paddr_i == REG_STAT_OSD_ACCEPTS) begin
      local_read_only = 1'b1;
      local_rdata = stats_regfile_snapshot_i.osd_accepts;
    end else if (paddr_i == REG_STAT_ERASED) begin
      local_read_only = 1'b1;
      local_rdata = stats_regfile_snapshot_i.erased_decisions;
    end else if (paddr_i == REG_STAT_ERASED_ACCEPTS) begin
      local_read_only = 1'b1;
      local_rdata = stats_regfile_snapshot_i.erased_accepts;
    end else if (paddr_i == REG_STAT_LIMIT_REJECTS) begin
      local_read_only = 1'b1;
      local_rdata = stats_regfile_snapshot_i.limit_rejects;
    end else if ((paddr_i >= REG_ERASED_HIST_BASE) && (paddr_i <= ERASED_HIST_LAST)) begin
      local_read_only = 1'b1;
      local_rdata = stats_regfile_snapshot_i.erased_hist[paddr_i[2+:ERASED_HIST_INDEX_W]];
    end else if (addr_osd_hist && (paddr_i < REG_OSD_COST_HIST_BASE)) begin
      local_read_only = 1'b1;
      local_rdata = stats_regfile_snapshot_i.osd_conf_hist[hist_index];
    end else if (addr_osd_hist) begin
      local_read_only = 1'b1;
      local_rdata = stats_regfile_snapshot_i.osd_cost_hist[hist_index];
    end else begin
      local_hit = 1'b0;
    end
    if (!local_hit) begin
      local_read_only = 1'b0;
      local_rdata = '0;
    end
  end

  assign local_error = !local_hit
                       || (pwrite_i && local_read_only)
                       || (pwrite_i && (paddr_i == REG_CMD) && cmd_commit_bit && commit_busy);

  // configuration space
  // The request is raised from the setup phase and held until the store
  // answers, which keeps flop-field accesses free of wait states when the
  // store answers in the cycle it sees the request.
  assign regfile_store_cfg_req_o.valid = psel_i && !addr_local && !pready_q && !cfg_refuse;
  assign regfile_store_cfg_req_o.write = pwrite_i;
  assign regfile_store_cfg_req_o.addr = paddr_i;
  assign regfile_store_cfg_req_o.wdata = pwdata_i;
  assign regfile_store_cfg_req_o.strb = pstrb_i;
  assign cfg_fire = regfile_store_cfg_req_o.valid && store_regfile_cfg_rsp_i.done;

  // A configuration write that meets a commit pulse on its way to the store is
  // refused here without a wait state, as the store would refuse it a cycle later.
  assign cfg_refuse = apb_setup && !addr_local && pwrite_i && commit_q;

  // apb response
  always_comb begin
    prdata_d = '0;
    if (local_read_access) begin
      prdata_d = local_rdata;
    end else if (cfg_fire && !pwrite_i) begin
      prdata_d = store_regfile_cfg_rsp_i.rdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q <= local_respond || cfg_fire || cfg_refuse;
      pslverr_q <= (local_respond && local_error) || (cfg_fire && store_regfile_cfg_rsp_i.error)
                   || cfg_refuse;
      prdata_q <= prdata_d;
    end
  end

  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o = prdata_q;

  // local writes, in the completing access cycle
  assign local_write = apb_access && pready_q && !pslverr_q && pwrite_i && addr_local;
  assign write_ctrl = local_write && (paddr_i == REG_CTRL) && pstrb_i[0];
  assign write_cmd = local_write && (paddr_i == REG_CMD) && pstrb_i[0];
  assign write_irq_status = local_write && (paddr_i == REG_IRQ_STATUS) && pstrb_i[0];
  assign write_irq_enable = local_write && (paddr_i == REG_IRQ_ENABLE) && pstrb_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_enable_q <= 1'b0;
    end else if (write_ctrl) begin
      ctrl_enable_q <= pwdata_i[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (write_irq_enable) begin
      irq_enable_q <= pwdata_i[IRQ_W-1:0];
    end
  end

  // command pulses
  assign cmd_en = write_cmd || commit_q || flush_q || snapshot_q || clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= 1'b0;
      flush_q <= 1'b0;
      snapshot_q <= 1'b0;
      clear_q <= 1'b0;
    end else if (cmd_en) begin
      commit_q <= write_cmd && pwdata_i[CMD_COMMIT];
      flush_q <= write_cmd && pwdata_i[CMD_FLUSH];
      snapshot_q <= write_cmd && pwdata_i[CMD_SNAPSHOT];
      clear_q <= write_cmd && pwdata_i[CMD_CLEAR];
    end
  end

  assign regfile_store_commit_o = commit_q;
  assign regfile_ingest_flush_o = flush_q;
  assign regfile_stats_snapshot_o = snapshot_q;
  assign regfile_stats_clear_o = clear_q;
  assign regfile_ingest_enable_o = ctrl_enable_q;

  // interrupt status, set wins over a clear in the same cycle
  assign irq_set[IRQ_COMMIT_DONE] = store_regfile_status_i.commit_done;
  assign irq_set[IRQ_COMMIT_ERROR] = store_regfile_status_i.commit_error;
  assign irq_set[IRQ_FRAME_ERROR] = ingest_regfile_event_i.frame_error;
  assign irq_set[IRQ_TAG_GAP] = ingest_regfile_event_i.tag_gap;
  assign irq_set[IRQ_TIMEOUT] = decision_regfile_event_i.valid
                                && (decision_regfile_event_i.beat.status == STATUS_TIMEOUT);
  assign irq_set[IRQ_OVERRUN] = ingest_regfile_event_i.overrun;
  assign irq_clear = write_irq_status ? pwdata_i[IRQ_W-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else if (write_irq_status || (irq_set != '0)) begin
      irq_status_q <= irq_status_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, pwdata_i, decision_regfile_event_i};

endmodule
