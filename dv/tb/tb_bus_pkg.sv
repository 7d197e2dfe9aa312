package tb_bus_pkg;

  import imb_pkg::*;
  import tb_pkg::*;

  // the testbench top raises tick one time unit after every rising edge, so that waiting code
  // sees the handshakes of that edge and queues the next request before the falling edge, and
  // raises rise at the edge itself
  class tb_clock;
    static event tick;
    static event rise;
    static longint unsigned cycle = 0;
    static bit reset_n = 1'b0;

    static task automatic wait_cycles(input int unsigned count);
      repeat (count) @(tick);
    endtask
  endclass

  // apb requests, served in order by the master model
  class tb_apb;
    static bit request_write[$];
    static logic [APB_ADDR_W-1:0] request_addr[$];
    static logic [31:0] request_wdata[$];
    static logic [3:0] request_strb[$];
    static int unsigned request_id[$];
    static int unsigned next_id = 0;
    static int unsigned complete_count = 0;
    static int unsigned epoch = 0;
    static logic [31:0] result_rdata[int unsigned];
    static bit result_error[int unsigned];

    static function void flush();
      request_write.delete();
      request_addr.delete();
      request_wdata.delete();
      request_strb.delete();
      request_id.delete();
      epoch++;
    endfunction

    static function int unsigned pending();
      return request_id.size();
    endfunction

    // ok is 0 when a reset cut the transfer short
    static task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] wdata,
                                   input logic [3:0] strb, output logic [31:0] rdata, output bit error,
                                   output bit ok);
      int unsigned id;
      int unsigned start_epoch;
      rdata = '0;
      error = 1'b0;
      ok = 1'b0;
      id = next_id;
      next_id++;
      start_epoch = epoch;
      request_write.push_back(write);
      request_addr.push_back(addr);
      request_wdata.push_back(wdata);
      request_strb.push_back(strb);
      request_id.push_back(id);
      while (complete_count <= id && epoch == start_epoch) @(tb_clock::tick);
      if (epoch != start_epoch) return;
      rdata = result_rdata[id];
      error = result_error[id];
      result_rdata.delete(id);
      result_error.delete(id);
      ok = 1'b1;
    endtask

    static task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] wdata, output bit error);
      logic [31:0] rdata;
      bit ok;
      transfer(1'b1, addr, wdata, 4'hF, rdata, error, ok);
    endtask

    static task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] rdata, output bit error);
      bit ok;
      transfer(1'b0, addr, '0, 4'h0, rdata, error, ok);
    endtask
  endclass

  // syndrome beats, driven in order by the aggregator model
  class tb_stream;
    static logic [AXIS_DATA_W-1:0] queue_data[$];
    static logic [TUSER_W-1:0] queue_user[$];
    static bit queue_last[$];
    static int unsigned queue_gap[$];
    static int unsigned queue_id[$];
    static int unsigned next_id = 0;
    static int unsigned accepted_count = 0;
    static int unsigned present_id = 0;
    static int unsigned epoch = 0;

    // random idle cycles before each beat, on top of the gap the caller asks for
    static int unsigned gap_max = 0;

    static function void flush();
      queue_data.delete();
      queue_user.delete();
      queue_last.delete();
      queue_gap.delete();
      queue_id.delete();
      epoch++;
    endfunction

    static function int unsigned push(input logic [63:0] data, input logic [TUSER_W-1:0] user, input bit last,
                                      input int unsigned gap);
      queue_data.push_back(data);
      queue_user.push_back(user);
      queue_last.push_back(last);
      queue_gap.push_back(gap);
      queue_id.push_back(next_id);
      next_id++;
      return next_id - 1;
    endfunction

    // limit 0 waits without bound
    static task automatic wait_done(input int unsigned id, input int unsigned limit, output bit accepted);
      int unsigned waited;
      int unsigned start_epoch;
      start_epoch = epoch;
      waited = 0;
      while (accepted_count <= id && epoch == start_epoch && (limit == 0 || waited < limit)) begin
        @(tb_clock::tick);
        waited++;
      end
      accepted = (accepted_count > id) && (epoch == start_epoch);
    endtask

    // the beat queued by present is the one wait_accept waits for
    static function void present(input logic [63:0] data, input logic [TUSER_W-1:0] user, input bit last);
      present_id = push(data, user, last, 0);
    endfunction

    static task automatic wait_accept(input int unsigned limit, output bit accepted);
      wait_done(present_id, limit, accepted);
    endtask

    // ok is 0 when a reset cut the beat short
    static task automatic send(input logic [63:0] data, input logic [TUSER_W-1:0] user, input bit last,
                               input int unsigned gap, output bit ok);
      int unsigned id;
      if (!tb_clock::reset_n) begin
        ok = 1'b0;
        @(tb_clock::tick);
        return;
      end
      id = push(data, user, last, gap + ((gap_max != 0) ? rand_range(0, gap_max) : 0));
      wait_done(id, 0, ok);
    endtask
  endclass

  // expected decision beats in order; a beat may match one of two patterns
  class tb_expect;
    static logic [63:0] expected_data[$];
    static logic [63:0] expected_mask[$];
    static logic [63:0] other_data[$];
    static logic [63:0] other_mask[$];
    static bit has_other[$];

    static function void expect_beat(input logic [63:0] data, input logic [63:0] mask);
      expected_data.push_back(data);
      expected_mask.push_back(mask);
      other_data.push_back('0);
      other_mask.push_back('0);
      has_other.push_back(1'b0);
    endfunction

    static function void expect_either(input logic [63:0] data, input logic [63:0] mask,
                                       input logic [63:0] alternative, input logic [63:0] alternative_mask);
      expected_data.push_back(data);
      expected_mask.push_back(mask);
      other_data.push_back(alternative);
      other_mask.push_back(alternative_mask);
      has_other.push_back(1'b1);
    endfunction

    static function int unsigned pending();
      return expected_data.size();
    endfunction

    static function void clear();
      expected_data.delete();
      expected_mask.delete();
      other_data.delete();
      other_mask.delete();
      has_other.delete();
    endfunction

    static function void pop();
      void'(expected_data.pop_front());
      void'(expected_mask.pop_front());
      void'(other_data.pop_front());
      void'(other_mask.pop_front());
      void'(has_other.pop_front());
    endfunction
  endclass

endpackage
