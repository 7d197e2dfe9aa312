module imb_store_table
  import imb_pkg::*;
#(
    parameter int unsigned WIDTH = LLR_ROW_W
) (
    input logic clk_i,
    input logic rst_ni,

    // datapath read, always served
    input table_req_t datapath_table_req_i,

    // re-sync copy from the active bank into the other one
    input  logic store_table_copy_start_i,
    input  logic store_table_copy_bank_i,
    input  logic store_table_copy_dem_i,
    output logic table_store_copy_busy_o,

    // register access in idle cycles
    input  logic                    store_table_access_i,
    input  logic                    store_table_write_i,
    input  logic [TABLE_ADDR_W-1:0] store_table_addr_i,
    input  logic [       WIDTH-1:0] store_table_wdata_i,
    input  logic [       WIDTH-1:0] store_table_wmask_i,
    output logic                    table_store_grant_o,

    // RAM port
    output logic                    table_ram_req_o,
    output logic                    table_ram_we_o,
    output logic [TABLE_ADDR_W-1:0] table_ram_addr_o,
    output logic [       WIDTH-1:0] table_ram_wdata_o,
    output logic [       WIDTH-1:0] table_ram_wmask_o,
    input  logic [       WIDTH-1:0] ram_table_rdata_i
);

  localparam logic [TABLE_ROW_W-1:0] COPY_LAST_ROW = TABLE_ROW_W'(NB_MAX - 1);
  localparam logic [TABLE_ROW_W-1:0] COPY_DEM_ROW = TABLE_ROW_W'(DEM_COL);

  typedef enum logic [1:0] {
    COPY_READ,
    COPY_RAM_DATA,
    COPY_HELD_DATA
  } copy_phase_e;

  copy_phase_e                   copy_phase_q;
  logic                          copy_busy_q;
  logic                          copy_bank_q;
  logic        [TABLE_ROW_W-1:0] copy_row_q;
  logic        [TABLE_ROW_W-1:0] copy_last_q;
  logic        [      WIDTH-1:0] copy_data_q;
  logic                          port_free;
  logic                          copy_slot;
  logic                          copy_read;
  logic                          copy_write;
  logic                          copy_hold;
  logic                          copy_bank;
  logic                          access_grant;

  // datapath, then register access, then the copy
  assign port_free = !datapath_table_req_i.valid;
  assign access_grant = store_table_access_i && port_free;
  assign copy_slot = copy_busy_q && port_free && !store_table_access_i;
  assign copy_read = copy_slot && (copy_phase_q == COPY_READ);
  assign copy_write = copy_slot && (copy_phase_q != COPY_READ);
  assign copy_hold = copy_busy_q && !copy_slot && (copy_phase_q == COPY_RAM_DATA);

  // copy engine, a read then a write per row, the DEM row last once it has been written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_busy_q <= 1'b0;
      copy_bank_q <= 1'b0;
      copy_row_q  <= '0;
      copy_last_q <= COPY_LAST_ROW;
    end else if (store_table_copy_start_i) begin
      copy_busy_q <= 1'b1;
      copy_bank_q <= store_table_copy_bank_i;
      copy_row_q  <= '0;
      copy_last_q <= store_table_copy_dem_i ? COPY_DEM_ROW : COPY_LAST_ROW;
    end else if (copy_write) begin
      copy_busy_q <= (copy_row_q != copy_last_q);
      copy_row_q  <= copy_row_q + TABLE_ROW_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_phase_q <= COPY_READ;
    end else if (store_table_copy_start_i || copy_write) begin
      copy_phase_q <= COPY_READ;
    end else if (copy_read || copy_hold) begin
      copy_phase_q <= copy_read ? COPY_RAM_DATA : COPY_HELD_DATA;
    end
  end

  // Another read right after the copy's read replaces the RAM output, so the row is held here.
  always_ff @(posedge clk_i) begin
    if (copy_hold) begin
      copy_data_q <= ram_table_rdata_i;
    end
  end

  // port mux
  assign copy_bank = (copy_phase_q == COPY_READ) ? copy_bank_q : !copy_bank_q;

  always_comb begin
    table_ram_req_o = datapath_table_req_i.valid || access_grant || copy_read || copy_write;
    table_ram_we_o = copy_write || (access_grant && store_table_write_i);
    table_ram_addr_o = store_table_addr_i;
    table_ram_wdata_o = store_table_wdata_i;
    table_ram_wmask_o = store_table_wmask_i;
    if (datapath_table_req_i.valid) begin
      table_ram_addr_o = {datapath_table_req_i.bank, TABLE_ROW_W'(datapath_table_req_i.col)};
    end else if (copy_slot) begin
      table_ram_addr_o  = {copy_bank, copy_row_q};
      table_ram_wdata_o = (copy_phase_q == COPY_HELD_DATA) ? copy_data_q : ram_table_rdata_i;
      table_ram_wmask_o = '1;
    end
  end

  assign table_store_copy_busy_o = copy_busy_q;
  assign table_store_grant_o = access_grant;

endmodule
