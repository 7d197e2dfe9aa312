module tb_vector_player
  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_lib_pkg::*;
();

  localparam int unsigned DRAIN_LIMIT = 200000;

  int unsigned lines_run = 0;
  int unsigned beats_sent = 0;
  int unsigned decisions_expected = 0;

  task automatic apb_expect(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data, input bit error_expected,
                            input int unsigned line_number);
    bit error;
    tb_apb::write(addr, data, error);
    if (error !== error_expected)
      tb_error($sformatf("vectors line %0d: write %h = %h gave PSLVERR %0d", line_number, addr, data, error));
  endtask

  task automatic play(input string path);
    int fd;
    string line;
    string op;
    int unsigned line_number;
    int unsigned gap;
    int fields;
    logic [63:0] value_a;
    logic [63:0] value_b;
    logic [63:0] value_c;
    bit error;
    bit ok;
    logic [31:0] rdata;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("vectors: cannot open %s", path));
      return;
    end
    line_number = 0;
    gap = 0;
    while ($fgets(line, fd) != 0) begin
      line_number++;
      fields = $sscanf(line, "%s", op);
      if (fields < 1 || op.len() == 0 || op[0] == "#") continue;
      lines_run++;
      case (op)
        "W", "X": begin
          fields = $sscanf(line, "%s %h %h", op, value_a, value_b);
          if (fields != 3) tb_error($sformatf("vectors line %0d: bad write", line_number));
          else apb_expect(APB_ADDR_W'(value_a), 32'(value_b), op == "X", line_number);
        end
        "S": begin
          fields = $sscanf(line, "%s %h %h %h", op, value_a, value_b, value_c);
          if (fields != 4) begin
            tb_error($sformatf("vectors line %0d: bad strobed write", line_number));
          end else begin
            tb_apb::transfer(1'b1, APB_ADDR_W'(value_a), 32'(value_b), 4'(value_c), rdata, error, ok);
            if (error)
              tb_error($sformatf("vectors line %0d: write %h = %h with strobes %h gave PSLVERR", line_number,
                                 value_a, value_b, value_c[3:0]));
          end
        end
        "R", "E": begin
          fields = $sscanf(line, "%s %h %h %h", op, value_a, value_b, value_c);
          if (fields != 4) begin
            tb_error($sformatf("vectors line %0d: bad read", line_number));
          end else begin
            tb_apb::read(APB_ADDR_W'(value_a), rdata, error);
            if (error !== (op == "E"))
              tb_error($sformatf("vectors line %0d: read %h gave PSLVERR %0d", line_number, value_a, error));
            if ((rdata & value_c[31:0]) !== (value_b[31:0] & value_c[31:0]))
              tb_error($sformatf("vectors line %0d: read %h = %h, expected %h mask %h", line_number,
                                         value_a, rdata, value_b[31:0], value_c[31:0]));
          end
        end
        "C": begin
          tb_apb::write(REG_CMD, 32'h1, error);
          if (error) tb_error($sformatf("vectors line %0d: commit refused", line_number));
          tb_lib::wait_commit(rdata);
        end
        "B": begin
          fields = $sscanf(line, "%s %h %h %h", op, value_a, value_b, value_c);
          if (fields != 4) begin
            tb_error($sformatf("vectors line %0d: bad beat", line_number));
          end else begin
            tb_stream::send(value_a, TUSER_W'(value_b), value_c[0], gap, ok);
            gap = 0;
            beats_sent++;
          end
        end
        "G": begin
          fields = $sscanf(line, "%s %d", op, value_a);
          gap += int'(value_a);
        end
        "D": begin
          fields = $sscanf(line, "%s %h", op, value_a);
          tb_expect::expect_beat(value_a, BEAT_ALL);
          decisions_expected++;
        end
        "Q": tb_lib::drain(DRAIN_LIMIT);
        "P": begin
          fields = $sscanf(line, "%s %d", op, value_a);
          tb_lib::cycles(int'(value_a));
        end
        default: tb_error($sformatf("vectors line %0d: unknown operation %s", line_number, op));
      endcase
      if (error_count > error_limit) break;
    end
    $fclose(fd);
    tb_lib::drain(DRAIN_LIMIT);
    tb_info($sformatf("vectors: %0d lines, %0d beats, %0d decisions from %s", lines_run, beats_sent,
                              decisions_expected, path));
  endtask

endmodule
