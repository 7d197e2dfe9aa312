module imb_formal_store_hold
  import imb_pkg::*;
(
    input logic              clk_i,
    input cfg_req_t          regfile_store_cfg_req_i,
    input logic              regfile_store_commit_i,
    input bank_event_t       ingest_store_bind_i,
    input bank_event_t       decision_store_release_i,
    input table_req_t        core_store_llr_req_i,
    input table_req_t        conf_store_support_req_i,
    input logic        [9:0] watch_bit_i
);

  // flop fields, permutation slots and column view of a bank
  localparam int unsigned BANK_BITS = $bits(bank_cfg_t) + $bits(bank_perm_t) + $bits(bank_view_t);
  localparam int unsigned JOBS_W = 3;
  localparam int unsigned BANK_ROW_BIT = TABLE_ADDR_W - 1;

  cfg_rsp_t                                          store_regfile_cfg_rsp;
  store_status_t                                     store_regfile_status;
  bank_cfg_array_t                                   store_cfg;
  logic                                              store_active_bank;
  logic                                              store_configured;
  logic            [        BANKS-1:0][CYCLES_W-1:0] store_job_cycles;
  bank_perm_array_t                                  store_perm;
  bank_view_array_t                                  store_view;
  logic            [    LLR_ROW_W-1:0]               store_core_llr_rdata;
  logic            [SUPPORT_ROW_W-1:0]               store_conf_support_rdata;

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Reset is driven rather than assumed, so that every flop with a reset
  // starts from its reset value and the sweep before a proof can fold it.
  logic rst_ni;

  assign rst_ni = started_q;

  imb_code_store u_code_store (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .regfile_store_cfg_req_i   (regfile_store_cfg_req_i),
      .store_regfile_cfg_rsp_o   (store_regfile_cfg_rsp),
      .regfile_store_commit_i    (regfile_store_commit_i),
      .store_regfile_status_o    (store_regfile_status),
      .store_cfg_o               (store_cfg),
      .store_active_bank_o       (store_active_bank),
      .store_configured_o        (store_configured),
      .store_job_cycles_o        (store_job_cycles),
      .store_perm_o              (store_perm),
      .store_view_o              (store_view),
      .ingest_store_bind_i       (ingest_store_bind_i),
      .decision_store_release_i  (decision_store_release_i),
      .core_store_llr_req_i      (core_store_llr_req_i),
      .store_core_llr_rdata_o    (store_core_llr_rdata),
      .conf_store_support_req_i  (conf_store_support_req_i),
      .store_conf_support_rdata_o(store_conf_support_rdata)
  );

  // table ram ports
  logic                    llr_write;
  logic [TABLE_ADDR_W-1:0] llr_addr;
  logic                    support_write;
  logic [TABLE_ADDR_W-1:0] support_addr;

  assign llr_write = u_code_store.u_llr_ram.req_i && u_code_store.u_llr_ram.we_i;
  assign llr_addr = u_code_store.u_llr_ram.addr_i;
  assign support_write = u_code_store.u_support_ram.req_i && u_code_store.u_support_ram.we_i;
  assign support_addr = u_code_store.u_support_ram.addr_i;

  // configuration access held until done, then one idle cycle
  logic     cfg_wait_q;
  logic     cfg_done_q;
  cfg_req_t cfg_last_q;
  logic     commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_wait_q <= 1'b0;
      cfg_done_q <= 1'b0;
      cfg_last_q <= '0;
      commit_q   <= 1'b0;
    end else begin
      cfg_wait_q <= regfile_store_cfg_req_i.valid && !store_regfile_cfg_rsp.done;
      cfg_done_q <= regfile_store_cfg_req_i.valid && store_regfile_cfg_rsp.done;
      cfg_last_q <= regfile_store_cfg_req_i;
      commit_q   <= regfile_store_commit_i;
    end
  end

  always_comb begin
    if (cfg_wait_q) begin
      assume (regfile_store_cfg_req_i == cfg_last_q);
    end
    if (cfg_done_q) begin
      assume (!regfile_store_cfg_req_i.valid);
    end
    if (regfile_store_commit_i) begin
      assume (!regfile_store_cfg_req_i.valid);
      assume (!store_regfile_status.busy);
      assume (!commit_q);
    end
  end

  // jobs bound per bank
  logic [ BANKS-1:0][JOBS_W-1:0] jobs_q;
  logic [JOBS_W-1:0]             jobs_total;

  assign jobs_total = jobs_q[0] + jobs_q[1];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_jobs
    logic bind_hit;
    logic release_hit;

    assign bind_hit = ingest_store_bind_i.valid && (ingest_store_bind_i.bank == BANK_W'(bank));
    assign release_hit = decision_store_release_i.valid
                         && (decision_store_release_i.bank == BANK_W'(bank));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        jobs_q[bank] <= '0;
      end else begin
        jobs_q[bank] <= jobs_q[bank] + JOBS_W'(bind_hit) - JOBS_W'(release_hit);
      end
    end

    always_comb begin
      if (release_hit) begin
        assume (jobs_q[bank] != '0);
      end
    end
  end

  always_comb begin
    if (ingest_store_bind_i.valid) begin
      assume (ingest_store_bind_i.bank == store_active_bank);
      assume (store_configured);
      assume ((jobs_total - JOBS_W'(decision_store_release_i.valid)) < JOBS_W'(WINDOWS));
    end
  end

  // one watched flop bit per bank, chosen freely
  logic [      9:0] watch_bit_q;
  logic [BANKS-1:0] watch_value;
  logic [BANKS-1:0] watch_value_q;
  logic [BANKS-1:0] bank_in_use;

  always_ff @(posedge clk_i) begin
    watch_bit_q   <= watch_bit_i;
    watch_value_q <= watch_value;
  end

  always_comb begin
    assume (watch_bit_i < 10'(BANK_BITS));
    if (started_q) begin
      assume (watch_bit_i == watch_bit_q);
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_watch
    logic [BANK_BITS-1:0] bank_bits;

    assign bank_bits = {store_view[bank], store_perm[bank], store_cfg[bank]};
    assign watch_value[bank] = bank_bits[watch_bit_i];
    assign bank_in_use[bank] = (jobs_q[bank] != '0)
                               || (ingest_store_bind_i.valid
                                   && (ingest_store_bind_i.bank == BANK_W'(bank)));
  end

  // properties
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_check
    always_comb begin
      if (rst_ni && started_q) begin
        assert ((jobs_q[bank] == '0) || (watch_value[bank] == watch_value_q[bank]));
        assert (!(bank_in_use[bank] && llr_write && (llr_addr[BANK_ROW_BIT] == BANK_W'(bank))));
        assert (!(bank_in_use[bank] && support_write
                  && (support_addr[BANK_ROW_BIT] == BANK_W'(bank))));
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_ni) begin
      cover (store_regfile_status.commit_done && (jobs_total != '0));
    end
  end

endmodule
