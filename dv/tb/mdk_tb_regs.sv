module mdk_tb_regs (
    input logic clk,
    input logic rst_n,

    output logic        s_axil_awvalid,
    input  logic        s_axil_awready,
    output logic [15:0] s_axil_awaddr,
    output logic        s_axil_wvalid,
    input  logic        s_axil_wready,
    output logic [31:0] s_axil_wdata,
    output logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_bvalid,
    output logic        s_axil_bready,
    input  logic [ 1:0] s_axil_bresp,
    output logic        s_axil_arvalid,
    input  logic        s_axil_arready,
    output logic [15:0] s_axil_araddr,
    input  logic        s_axil_rvalid,
    output logic        s_axil_rready,
    input  logic [31:0] s_axil_rdata,
    input  logic [ 1:0] s_axil_rresp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int POLL_LIMIT = 20000;

  int ticket_next = 0;
  int ticket_served = 0;
  int errors = 0;
  logic [31:0] written[logic [15:0]];
  int accesses = 0;

  initial begin
    s_axil_awvalid <= 1'b0;
    s_axil_awaddr <= '0;
    s_axil_wvalid <= 1'b0;
    s_axil_wdata <= '0;
    s_axil_wstrb <= '0;
    s_axil_bready <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_araddr <= '0;
    s_axil_rready <= 1'b0;
  end

  // one access at a time, in the order asked
  // callers take turns by ticket. a poll that asks again in the cycle it
  // releases the bus would otherwise starve a process already waiting, such
  // as the host's consumer index write that the poll itself is waiting for
  task automatic acquire();
    int ticket;
    ticket = ticket_next++;
    while (ticket != ticket_served) @(posedge clk);
  endtask

  task automatic release_bus();
    ticket_served++;
  endtask

  // raw transfers, called with the bus held
  task automatic write_raw(input logic [15:0] addr, input logic [31:0] data,
                           output logic [1:0] resp);
    bit address_done;
    bit data_done;

    s_axil_awvalid <= 1'b1;
    s_axil_awaddr <= addr;
    s_axil_wvalid <= 1'b1;
    s_axil_wdata <= data;
    s_axil_wstrb <= 4'hf;
    address_done = 1'b0;
    data_done = 1'b0;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        address_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        data_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
    end

    s_axil_bready <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
    accesses++;
  endtask

  task automatic read_raw(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr <= addr;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;

    s_axil_rready <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= 1'b0;
    accesses++;
  endtask

  // checked accesses
  // each body runs as a joined fork, so that every inlined copy compiles as a
  // separate C++ function
  task automatic write(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;

    fork
      begin
        acquire();
        write_raw(addr, data, resp);
        release_bus();
        if (resp == RESP_OKAY) written[addr] = data;
        if (resp != RESP_OKAY) begin
          errors++;
          $display("ERROR: register write %03h = %08h got response %0d, expected OKAY", addr, data,
                   resp);
        end
      end
    join
  endtask

  task automatic write_refused(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;

    fork
      begin
        acquire();
        write_raw(addr, data, resp);
        release_bus();
        if (resp != RESP_SLVERR) begin
          errors++;
          $display("ERROR: register write %03h = %08h got response %0d, expected SLVERR", addr, data,
                   resp);
        end
      end
    join
  endtask

  // a write, a second write presented as soon as the first is taken, and a
  // read presented once the second is taken. the read therefore samples the
  // block after the second write took effect
  task automatic write_pair(input logic [15:0] first_addr, input logic [31:0] first_data,
                            input logic [15:0] second_addr, input logic [31:0] second_data,
                            input logic [15:0] read_addr, output logic [1:0] first_resp,
                            output logic [1:0] second_resp, output logic [31:0] read_data);
    int stage;
    int responses;
    bit address_done;
    bit data_done;
    bit read_done;

    fork
      begin
        acquire();
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr <= first_addr;
        s_axil_wvalid <= 1'b1;
        s_axil_wdata <= first_data;
        s_axil_wstrb <= 4'hf;
        s_axil_bready <= 1'b1;
        stage = 0;
        responses = 0;
        address_done = 1'b0;
        data_done = 1'b0;
        read_done = 1'b0;
        while (responses < 2 || !read_done) begin
          @(posedge clk);

          // handshakes
          if (s_axil_awvalid && s_axil_awready) begin
            address_done = 1'b1;
            s_axil_awvalid <= 1'b0;
          end
          if (s_axil_wvalid && s_axil_wready) begin
            data_done = 1'b1;
            s_axil_wvalid <= 1'b0;
          end
          if (s_axil_bvalid && s_axil_bready) begin
            if (responses == 0) first_resp = s_axil_bresp;
            else second_resp = s_axil_bresp;
            responses++;
          end
          if (s_axil_arvalid && s_axil_arready) begin
            s_axil_arvalid <= 1'b0;
            s_axil_rready <= 1'b1;
          end
          if (s_axil_rvalid && s_axil_rready) begin
            read_data = s_axil_rdata;
            read_done = 1'b1;
            s_axil_rready <= 1'b0;
          end

          // next request
          if (address_done && data_done && stage == 0) begin
            s_axil_awvalid <= 1'b1;
            s_axil_awaddr <= second_addr;
            s_axil_wvalid <= 1'b1;
            s_axil_wdata <= second_data;
            address_done = 1'b0;
            data_done = 1'b0;
            stage = 1;
          end else if (address_done && data_done && stage == 1) begin
            s_axil_arvalid <= 1'b1;
            s_axil_araddr <= read_addr;
            stage = 2;
          end
        end
        s_axil_bready <= 1'b0;
        accesses += 3;
        release_bus();
        if (first_resp == RESP_OKAY) written[first_addr] = first_data;
        if (second_resp == RESP_OKAY) written[second_addr] = second_data;
      end
    join
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;

    fork
      begin
        acquire();
        read_raw(addr, data, resp);
        release_bus();
        if (resp != RESP_OKAY) begin
          errors++;
          $display("ERROR: register read %03h got response %0d", addr, resp);
        end
      end
    join
  endtask

  task automatic read_check(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] data;

    fork
      begin
        read(addr, data);
        if (data !== expected) begin
          errors++;
          $display("ERROR: register %03h reads %08h, expected %08h", addr, data, expected);
        end
      end
    join
  endtask

  task automatic read_refused(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    logic [1:0] resp;

    fork
      begin
        acquire();
        read_raw(addr, data, resp);
        release_bus();
        if (resp != RESP_SLVERR || data !== expected) begin
          errors++;
          $display("ERROR: register read %03h gave %08h response %0d, expected %08h with SLVERR",
                   addr, data, resp, expected);
        end
      end
    join
  endtask

  // a limit of 0 polls until the watchdog ends the test
  task automatic poll(input logic [15:0] addr, input logic [31:0] mask,
                      input logic [31:0] value, input int limit);
    logic [31:0] data;
    int count;

    fork
      begin
        count = 0;
        forever begin
          read(addr, data);
          if ((data & mask) == value) break;
          count++;
          if (limit != 0 && count >= limit)
            $fatal(1, "register %03h still %08h after %0d reads, waiting for %08h under mask %08h",
                   addr, data, count, value, mask);
        end
      end
    join
  endtask

  // called in the time step that releases reset, so the request is valid in
  // the first cycle after reset
  task automatic read_at_release(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    logic [1:0] resp;

    fork
      begin
        acquire();
        read_raw(addr, data, resp);
        release_bus();
        if (resp != RESP_OKAY || data !== expected) begin
          errors++;
          $display("ERROR: first read after reset of %03h gave %08h response %0d, expected %08h",
                   addr, data, resp, expected);
        end
      end
    join
  endtask

  // register script
  task automatic play(input string path);
    int file;
    string line;
    int line_number;
    byte kind;
    logic [31:0] addr;
    logic [31:0] first;
    logic [31:0] second;
    int fields;

    fork
      begin
        file = $fopen(path, "r");
        if (file == 0) $fatal(1, "cannot open %s", path);
        line_number = 0;
        while ($fgets(line, file) > 0) begin
          line_number++;
          if (line.len() < 2 || line.getc(0) == "#") continue;
          kind = line.getc(0);
          fields = $sscanf(line.substr(2, line.len() - 1), "%h %h %h", addr, first, second);
          case (kind)
            "W": write(addr[15:0], first);
            "E": write_refused(addr[15:0], first);
            "R": read_check(addr[15:0], first);
            "X": read_refused(addr[15:0], first);
            "P": begin
              if (fields != 3) $fatal(1, "%s:%0d: poll needs a mask and a value", path, line_number);
              poll(addr[15:0], first, second, POLL_LIMIT);
            end
            default: $fatal(1, "%s:%0d: unknown command %s", path, line_number, line);
          endcase
        end
        $fclose(file);
      end
    join
  endtask

endmodule
