`timescale 1ps / 1ps

module hfh_tb_apb (
    input  logic            clk,
    input  logic            rst_n,
    input  longint unsigned cycle,
    output logic            psel,
    output logic            penable,
    output logic            pwrite,
    output logic     [15:0] paddr,
    output logic     [31:0] pwdata,
    input  logic     [31:0] prdata,
    input  logic            pready,
    input  logic            pslverr,
    input  logic            input_ready,  // s_a_tready
    input  int unsigned     clear_cycles,
    input  logic            lines_done,
    input  int unsigned     quiet_cycles,
    output logic            reset_request,
    output int unsigned     reset_length,
    output logic            go,
    output logic            done
);

  int script_fd;
  int log_fd;
  int line_number = 0;
  bit bus_busy = 1'b0;
  longint unsigned ready_fall_cycle = 0;
  bit ready_seen = 1'b0;

  // Datapath reset start, seen as s_a_tready falling while rst_n is high
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_seen <= 1'b0;
    end else begin
      ready_seen <= input_ready;
      if (ready_seen && !input_ready) ready_fall_cycle <= cycle;
    end
  end

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    reset_request = 1'b0;
    reset_length = 0;
    go = 1'b0;
    done = 1'b0;
  end

  // TRANSFER
  // Called right after a clock edge. The setup phase is the next cycle and the access
  // phase follows until pready. The returned cycle is the one that sampled pready high.
  // The bus is released by tick() rather than at the end of a transfer, because Verilator
  // commits two nonblocking writes of one signal in one time step in code order, not in
  // execution order, when they come from different inlined calls.
  task automatic transfer(input bit write, input logic [15:0] address, input logic [31:0] data,
                          output logic [31:0] read_data, output logic error,
                          output longint unsigned end_cycle);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= write ? data : 32'h0;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    read_data = prdata;
    error = pslverr;
    end_cycle = cycle;
    bus_busy = 1'b1;
    $fdisplay(log_fd, "%0d %s %04h %08h %0d", end_cycle, write ? "W" : "R", address,
              write ? data : read_data, error);
  endtask

  task automatic tick();
    if (bus_busy) begin
      psel    <= 1'b0;
      penable <= 1'b0;
      bus_busy = 1'b0;
    end
    @(posedge clk);
  endtask

  task automatic wait_cycle(input longint unsigned due);
    while (cycle + 1 < due) tick();
  endtask

  // SCRIPT
  initial begin
    string text;
    string operation;
    longint unsigned due;
    logic [15:0] address;
    logic [31:0] data;
    logic [31:0] expect_value;
    logic [31:0] mask;
    logic [31:0] read_data;
    logic error;
    longint unsigned end_cycle;
    longint unsigned limit;
    longint unsigned start_cycle;
    int fields;

    #1;
    script_fd = $fopen({tb_top.dir, "/apb.txt"}, "r");
    log_fd = $fopen({tb_top.dir, "/apb_log.txt"}, "w");
    if (script_fd == 0) tb_top.fail("apb.txt is missing");
    if (log_fd == 0) tb_top.fail("cannot open apb_log.txt");
    @(posedge clk);

    while (script_fd != 0 && !$feof(script_fd)) begin
      text = "";
      if ($fgets(text, script_fd) == 0) break;
      line_number++;
      fields = $sscanf(text, "%d %s", due, operation);
      if (fields <= 0 || text.substr(0, 0) == "#") continue;
      if (fields != 2) begin
        tb_top.fail($sformatf("apb.txt line %0d unparsed: %s", line_number, text));
        break;
      end
      wait_cycle(due);

      case (operation)
        "W", "WE": begin
          if ($sscanf(text, "%d %s %h %h", due, operation, address, data) != 4) begin
            tb_top.fail($sformatf("apb.txt line %0d unparsed: %s", line_number, text));
            break;
          end
          transfer(1'b1, address, data, read_data, error, end_cycle);
          if (error != (operation == "WE")) begin
            tb_top.fail($sformatf("apb.txt line %0d: write %04h pslverr %0d, expected %0d",
                                  line_number, address, error, operation == "WE"));
          end
        end

        "R": begin
          if ($sscanf(text, "%d %s %h %h %h", due, operation, address, expect_value, mask) != 5)
          begin
            tb_top.fail($sformatf("apb.txt line %0d unparsed: %s", line_number, text));
            break;
          end
          transfer(1'b0, address, 32'h0, read_data, error, end_cycle);
          if ((read_data & mask) != expect_value) begin
            tb_top.fail($sformatf("apb.txt line %0d: read %04h = %08h, expected %08h mask %08h",
                                  line_number, address, read_data, expect_value, mask));
          end
        end

        "POLL": begin
          if ($sscanf(
                  text, "%d %s %h %h %h %d", due, operation, address, expect_value, mask, limit
              ) != 6) begin
            tb_top.fail($sformatf("apb.txt line %0d unparsed: %s", line_number, text));
            break;
          end
          start_cycle = cycle;
          do begin
            transfer(1'b0, address, 32'h0, read_data, error, end_cycle);
          end while ((read_data & mask) != expect_value && end_cycle - start_cycle < limit);
          if ((read_data & mask) != expect_value) begin
            tb_top.fail($sformatf(
                        "apb.txt line %0d: poll %04h = %08h, expected %08h mask %08h within %0d cycles",
                        line_number, address, read_data, expect_value, mask, limit));
          end
        end

        "RST": begin
          if ($sscanf(text, "%d %s %d", due, operation, reset_length) != 3) begin
            tb_top.fail($sformatf("apb.txt line %0d unparsed: %s", line_number, text));
            break;
          end
          reset_request <= 1'b1;
          tick();
          reset_request <= 1'b0;
          while (rst_n) tick();
          while (!rst_n) tick();
          start_cycle = cycle;
          while (cycle + 1 < start_cycle + tb_top.apb_ready_delay) tick();
        end

        "GO": begin
          go <= 1'b1;
        end

        "WAIT_DP": begin
          // The next transfer's setup phase lands in the first cycle after the clear,
          // which the interface specification fixes at clear_cycles after the fall.
          start_cycle = cycle;
          while (!(ready_fall_cycle > start_cycle && !input_ready)) tick();
          while (cycle + 1 < ready_fall_cycle + clear_cycles) tick();
        end

        "IDLE": begin
          if ($sscanf(text, "%d %s %d", due, operation, limit) != 3) begin
            tb_top.fail($sformatf("apb.txt line %0d unparsed: %s", line_number, text));
            break;
          end
          while (!(lines_done && quiet_cycles >= limit)) tick();
        end

        default: begin
          tb_top.fail($sformatf("apb.txt line %0d: unknown operation %s", line_number, operation));
          break;
        end
      endcase
    end

    if (bus_busy) tick();
    done <= 1'b1;
  end

  final begin
    if (log_fd != 0) $fclose(log_fd);
  end

endmodule
