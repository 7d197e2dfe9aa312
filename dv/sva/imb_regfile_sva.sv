module imb_regfile_sva
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                               psel_i,
    input logic                               penable_i,
    input logic                               pwrite_i,
    input logic            [  APB_ADDR_W-1:0] paddr_i,
    input logic            [  APB_DATA_W-1:0] pwdata_i,
    input logic            [APB_DATA_W/8-1:0] pstrb_i,
    input logic            [  APB_DATA_W-1:0] prdata_o,
    input logic                               pready_o,
    input logic                               pslverr_o,
    input logic                               irq_o,
    input logic                               regfile_ingest_enable_o,
    input logic                               regfile_ingest_flush_o,
    input cfg_req_t                           regfile_store_cfg_req_o,
    input cfg_rsp_t                           store_regfile_cfg_rsp_i,
    input logic                               regfile_store_commit_o,
    input store_status_t                      store_regfile_status_i,
    input ingest_event_t                      ingest_regfile_event_i,
    input stats_event_t                       decision_regfile_event_i,
    input logic                               regfile_stats_snapshot_o,
    input logic                               regfile_stats_clear_o,
    input stats_snapshot_t                    stats_regfile_snapshot_i
);

  localparam int unsigned IRQ_W = 6;
  localparam logic [APB_ADDR_W-1:0] OSD_GAP_END = 14'h0500;

  logic             access;
  logic             complete;
  logic             setup;
  logic             addr_config;
  logic             addr_osd_conf;
  logic             addr_osd_cost;
  logic             addr_osd_gap;
  logic [      3:0] hist_bin;
  logic [     31:0] erased_word;
  logic [     31:0] osd_conf_word;
  logic [     31:0] osd_cost_word;
  logic             addr_erased_hist;
  logic             addr_erasure_gap;
  logic             addr_table;
  logic             addr_mapped;
  logic             addr_read_only;
  logic             cmd_commit_write;
  logic             any_command;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_model_q;
  logic [IRQ_W-1:0] irq_enable_model_q;
  logic             write_done;
  logic             out_of_reset_q;

  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign complete = access && pready_o;
  assign addr_osd_conf = (paddr_i[1:0] == 2'b00) && (paddr_i >= REG_OSD_CONF_HIST_BASE)
                         && (paddr_i < REG_OSD_CONF_HIST_BASE + APB_ADDR_W'(4 * HIST_BINS));
  assign addr_osd_cost = (paddr_i[1:0] == 2'b00) && (paddr_i >= REG_OSD_COST_HIST_BASE)
                         && (paddr_i < REG_OSD_COST_HIST_BASE + APB_ADDR_W'(4 * HIST_BINS));
  assign addr_osd_gap = (paddr_i >= REG_OSD_COST_HIST_BASE + APB_ADDR_W'(4 * HIST_BINS))
                        && (paddr_i < OSD_GAP_END);
  assign addr_erased_hist = (paddr_i[1:0] == 2'b00) && (paddr_i >= REG_ERASED_HIST_BASE)
                            && (paddr_i < REG_ERASED_HIST_BASE + APB_ADDR_W'(4 * ERASED_HIST_BINS));
  assign addr_erasure_gap = (paddr_i > REG_STAT_LIMIT_REJECTS) && (paddr_i < REG_ERASED_HIST_BASE);
  assign hist_bin = paddr_i[5:2];
  assign osd_conf_word = stats_regfile_snapshot_i.osd_conf_hist[hist_bin];
  assign osd_cost_word = stats_regfile_snapshot_i.osd_cost_hist[hist_bin];
  assign erased_word = stats_regfile_snapshot_i.erased_hist[hist_bin];
  // the osd histogram range is local, misaligned addresses included
  assign addr_config = (paddr_i >= REG_CFG_GEOMETRY)
                       && (paddr_i[APB_ADDR_W-1:7] != REG_OSD_CONF_HIST_BASE[APB_ADDR_W-1:7]);
  assign addr_table = (paddr_i >= REG_CFG_LLR_BASE);
  assign cmd_commit_write = pwrite_i && (paddr_i == REG_CMD) && pwdata_i[0] && pstrb_i[0];
  assign any_command = regfile_store_commit_o || regfile_ingest_flush_o
                       || regfile_stats_snapshot_o || regfile_stats_clear_o;
  assign write_done = complete && pwrite_i && !pslverr_o;

  // local register map
  always_comb begin
    addr_mapped = 1'b1;
    addr_read_only = 1'b0;
    case (paddr_i)
      REG_ID, REG_STATUS, REG_COMMIT_ERROR, REG_STAT_WINDOWS, REG_STAT_OVERRUNS,
          REG_STAT_OSD_RUNS, REG_STAT_OSD_SOLVED, REG_STAT_OSD_ACCEPTS, REG_STAT_ERASED,
          REG_STAT_ERASED_ACCEPTS, REG_STAT_LIMIT_REJECTS:
      addr_read_only = 1'b1;
      REG_CTRL, REG_CMD, REG_IRQ_STATUS, REG_IRQ_ENABLE: addr_read_only = 1'b0;
      default: begin
        if ((paddr_i[1:0] == 2'b00) && (paddr_i >= REG_STAT_BASE)
            && (paddr_i < REG_STAT_BASE + APB_ADDR_W'(4 * STAT_COUNTERS))) begin
          addr_read_only = 1'b1;
        end else if ((paddr_i[1:0] == 2'b00) && (paddr_i >= REG_HIST_BASE)
                     && (paddr_i < REG_HIST_BASE + APB_ADDR_W'(4 * HIST_BINS))) begin
          addr_read_only = 1'b1;
        end else if (addr_osd_conf || addr_osd_cost || addr_erased_hist) begin
          addr_read_only = 1'b1;
        end else begin
          addr_mapped = 1'b0;
        end
      end
    endcase
  end

  // interrupt model
  assign irq_set = {
    ingest_regfile_event_i.overrun,
    decision_regfile_event_i.valid && (decision_regfile_event_i.beat.status == STATUS_TIMEOUT),
    ingest_regfile_event_i.tag_gap,
    ingest_regfile_event_i.frame_error,
    store_regfile_status_i.commit_error,
    store_regfile_status_i.commit_done
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_model_q <= '0;
      irq_enable_model_q <= '0;
    end else begin
      if (write_done && (paddr_i == REG_IRQ_STATUS) && pstrb_i[0]) begin
        irq_model_q <= (irq_model_q & ~pwdata_i[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_model_q <= irq_model_q | irq_set;
      end
      if (write_done && (paddr_i == REG_IRQ_ENABLE) && pstrb_i[0]) begin
        irq_enable_model_q <= pwdata_i[IRQ_W-1:0];
      end
    end
  end

  // A reset that spans one rising edge is already released when the checks of that edge run,
  // so disable iff does not cover them. Checks that reach back across an edge are guarded by
  // this flop, which reads 0 at the first edge after every reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // local read data is taken in the first access cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && (paddr_i == REG_IRQ_STATUS)
    |-> (prdata_o == APB_DATA_W'($past(
      irq_model_q
  ))))
  else $error("irq status read differs from the set and clear history");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && (paddr_i == REG_IRQ_ENABLE)
    |-> (prdata_o == APB_DATA_W'($past(
      irq_enable_model_q
  ))))
  else $error("irq enable read differs from the written value");

  assert property (@(posedge clk_i) disable iff (!rst_ni) out_of_reset_q |-> irq_o == $past(
      |(irq_model_q & irq_enable_model_q)
  ))
  else $error("irq_o is not the registered masked status");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && (paddr_i == REG_COMMIT_ERROR)
    |-> (prdata_o == APB_DATA_W'($past(
      store_regfile_status_i.error_code
  ))) && !pslverr_o)
  else $error("commit error read differs from the store's rule bits");

  // statistics snapshots of the sliding-window mode
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && (paddr_i == REG_STAT_WINDOWS)
    |-> (prdata_o == $past(
      stats_regfile_snapshot_i.windows
  )) && !pslverr_o)
  else $error("window counter read differs from its snapshot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && (paddr_i == REG_STAT_OVERRUNS)
    |-> (prdata_o == $past(
      stats_regfile_snapshot_i.overruns
  )) && !pslverr_o)
  else $error("overrun counter read differs from its snapshot");

  // OSD statistics snapshots
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && (paddr_i == REG_STAT_OSD_RUNS)
    |-> (prdata_o == $past(
      stats_regfile_snapshot_i.osd_runs
  )) && !pslverr_o)
  else $error("osd run counter read differs from its snapshot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && (paddr_i == REG_STAT_OSD_SOLVED)
    |-> (prdata_o == $past(
      stats_regfile_snapshot_i.osd_solved
  )) && !pslverr_o)
  else $error("osd solved counter read differs from its snapshot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && (paddr_i == REG_STAT_OSD_ACCEPTS)
    |-> (prdata_o == $past(
      stats_regfile_snapshot_i.osd_accepts
  )) && !pslverr_o)
  else $error("osd accept counter read differs from its snapshot");

  // erasure statistics snapshots
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && (paddr_i == REG_STAT_ERASED)
    |-> (prdata_o == $past(
      stats_regfile_snapshot_i.erased_decisions
  )) && !pslverr_o)
  else $error("erased counter read differs from its snapshot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && (paddr_i == REG_STAT_ERASED_ACCEPTS)
    |-> (prdata_o == $past(
      stats_regfile_snapshot_i.erased_accepts
  )) && !pslverr_o)
  else $error("erased accept counter read differs from its snapshot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && (paddr_i == REG_STAT_LIMIT_REJECTS)
    |-> (prdata_o == $past(
      stats_regfile_snapshot_i.limit_rejects
  )) && !pslverr_o)
  else $error("limit-reject counter read differs from its snapshot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && addr_erased_hist
    |-> (prdata_o == $past(
      erased_word
  )) && !pslverr_o)
  else $error("erased-count histogram read differs from its snapshot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && addr_erasure_gap |-> pslverr_o && (prdata_o == '0))
  else $error("access between the erasure counters and their histogram without an error");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && addr_osd_conf
    |-> (prdata_o == $past(
      osd_conf_word
  )) && !pslverr_o)
  else $error("osd confidence histogram read differs from its snapshot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && addr_osd_cost
    |-> (prdata_o == $past(
      osd_cost_word
  )) && !pslverr_o)
  else $error("osd cost histogram read differs from its snapshot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && addr_osd_gap |-> pslverr_o && (prdata_o == '0))
  else $error("access above the osd histograms without an error");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (addr_osd_conf || addr_osd_cost) |-> !regfile_store_cfg_req_o.valid)
  else $error("osd histogram access forwarded to the code store");

  // reset levels
  assert property (@(posedge clk_i)
    !rst_ni |-> !pready_o && !pslverr_o && !irq_o && !any_command && !regfile_ingest_enable_o)
  else $error("regfile output high in reset");

  // wait states, the same for refused and accepted accesses
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && !addr_table && (pwrite_i || addr_config) |-> pready_o)
  else $error("wait state on a local write or a configuration flop field");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    setup && !pwrite_i && !addr_config ##1 out_of_reset_q
    |-> !pready_o ##1 (pready_o || !out_of_reset_q))
  else $error("local read without exactly one wait state");

  // a read right behind a commit command already sees the commit busy
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    setup && !pwrite_i && (paddr_i == REG_STATUS) && regfile_store_commit_o ##1 out_of_reset_q [*2]
    |-> complete && prdata_o[1])
  else $error("status read right after a commit misses the busy flag");

  // a configuration write that meets a commit on its way to the store is refused at once
  assert property (@(posedge clk_i) disable iff (!rst_ni) complete && addr_config |-> $past(
      store_regfile_cfg_rsp_i.done
  ) || pslverr_o)
  else $error("configuration access completed before the store answered");

  // local decode
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !addr_config && !addr_mapped |-> pslverr_o && (prdata_o == '0))
  else $error("unmapped address without an error");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && pwrite_i && !addr_config && addr_read_only |-> pslverr_o)
  else $error("write to a read-only register without an error");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && (paddr_i == REG_ID) |-> (prdata_o == ID_VALUE) && !pslverr_o)
  else $error("id register wrong");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && (paddr_i == REG_CMD) |-> (prdata_o == '0) && !pslverr_o)
  else $error("command register does not read zero");

  // configuration requests
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_store_cfg_req_o.valid |-> psel_i && addr_config)
  else $error("configuration request outside a configuration access");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_store_cfg_req_o.valid && !store_regfile_cfg_rsp_i.done ##1 out_of_reset_q
    |-> regfile_store_cfg_req_o.valid && $stable(
      regfile_store_cfg_req_o
  ))
  else $error("configuration request dropped or changed before done");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_regfile_cfg_rsp_i.done |-> regfile_store_cfg_req_o.valid)
  else $error("store answered without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_store_cfg_req_o.valid && store_regfile_cfg_rsp_i.done ##1 out_of_reset_q
    |-> !regfile_store_cfg_req_o.valid)
  else $error("configuration request held after done");

  // commands
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_store_commit_o |-> !store_regfile_status_i.busy)
  else $error("commit issued while the store is busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    setup && cmd_commit_write && (store_regfile_status_i.busy || regfile_store_commit_o)
    ##1 out_of_reset_q |-> pslverr_o ##1 !any_command)
  else $error("refused commit write acted");

  assert property (@(posedge clk_i) disable iff (!rst_ni) any_command |-> $past(
      write_done && (paddr_i == REG_CMD) && pstrb_i[0]
  ))
  else $error("command pulse without a command write");

  assert property (@(posedge clk_i) disable iff (!rst_ni) any_command |=> !any_command)
  else $error("command pulse longer than one cycle");

  logic unused_fields;
  assign unused_fields = ^{pwdata_i, pstrb_i, store_regfile_cfg_rsp_i, store_regfile_status_i,
                           ingest_regfile_event_i, decision_regfile_event_i,
                           stats_regfile_snapshot_i};

  // register accesses seen
  cover property (@(posedge clk_i) disable iff (!rst_ni) complete && pslverr_o && cmd_commit_write);

  cover property (@(posedge clk_i) disable iff (!rst_ni)
    complete && pslverr_o && !pwrite_i && !addr_config);

  cover property (@(posedge clk_i) disable iff (!rst_ni)
    setup && !pwrite_i && (paddr_i == REG_STATUS) && regfile_store_commit_o);

  cover property (@(posedge clk_i) disable iff (!rst_ni)
    complete && addr_config && pslverr_o && pwrite_i);

  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_set[4] && irq_enable_model_q[4]);

  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_set[5] && irq_enable_model_q[5]);

  cover property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_stats_snapshot_o && regfile_stats_clear_o);

  cover property (@(posedge clk_i) disable iff (!rst_ni) complete && !pwrite_i && addr_osd_cost);

  cover property (@(posedge clk_i) disable iff (!rst_ni) complete && pwrite_i && addr_osd_conf);

  cover property (@(posedge clk_i) disable iff (!rst_ni) complete && !pwrite_i && addr_erased_hist);

  cover property (@(posedge clk_i) disable iff (!rst_ni)
    complete && !pwrite_i && (paddr_i == REG_STAT_LIMIT_REJECTS));

endmodule
