// APB4 master with blocking read and write tasks.
module cal_apb_master
  import cal_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    output logic                      psel,
    output logic                      penable,
    output logic                      pwrite,
    output logic [APB_ADDR_WIDTH-1:0] paddr,
    output logic [APB_DATA_WIDTH-1:0] pwdata,
    output logic [               3:0] pstrb,
    output logic [               2:0] pprot,
    input  logic                      pready,
    input  logic [APB_DATA_WIDTH-1:0] prdata,
    input  logic                      pslverr
);

  typedef struct {
    bit                        write;
    logic [APB_ADDR_WIDTH-1:0] addr;
    logic [APB_DATA_WIDTH-1:0] data;
    logic [3:0]                strb;
  } request_t;

  bit                            busy;  // a transfer is queued or on the bus
  request_t                      requests                                    [$];
  longint                        issued;
  longint                        finished;
  logic     [APB_DATA_WIDTH-1:0] result_data                                 [longint];
  bit                            result_error                                [longint];
  int                            result_waits                                [longint];
  longint                        result_edge                                 [longint];

  // Completions are seen on the rising edge, before the slave's registers update.
  longint                        done_count;
  logic     [APB_DATA_WIDTH-1:0] done_data;
  logic                          done_error;
  longint                        done_edge;
  longint                        edges;  // rising edges since time zero

  initial edges = 0;

  always @(posedge clk) begin
    edges++;
    if (rst_n && psel && penable && pready) begin
      done_data  = prdata;
      done_error = pslverr;
      done_edge  = edges;
      done_count++;
    end
  end

  // TRANSFER ENGINE
  // One process drives the bus, with blocking assignments on the falling edge. Callers only
  // queue requests, which keeps the many call sites small.
  initial begin
    request_t request;
    longint   start;
    int       waits;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    busy = 1'b0;
    issued = 0;
    finished = 0;
    done_count = 0;
    forever begin
      @(negedge clk);
      while (requests.size() != 0) begin
        request = requests.pop_front();
        psel = 1'b1;
        penable = 1'b0;
        pwrite = request.write;
        paddr = request.addr;
        if (request.write) pwdata = request.data;
        else pwdata = APB_DATA_WIDTH'($urandom());
        pstrb = request.write ? request.strb : 4'b0000;
        pprot = 3'($urandom());
        @(negedge clk);
        penable = 1'b1;
        start   = done_count;
        waits   = 0;
        @(negedge clk);
        while (done_count == start) begin
          waits++;
          @(negedge clk);
        end
        result_data[finished]  = done_data;
        result_error[finished] = done_error;
        result_waits[finished] = waits;
        result_edge[finished]  = done_edge;
        finished++;
        psel = 1'b0;
        penable = 1'b0;
      end
      busy = issued != finished;
    end
  end

  // QUEUED TRANSFERS
  // Transfers posted together run back to back, a write every two cycles and a read every three.
  function automatic longint post(input bit write, input logic [APB_ADDR_WIDTH-1:0] addr,
                                  input logic [APB_DATA_WIDTH-1:0] wdata, input logic [3:0] strb);
    longint ticket;
    ticket = issued;
    issued++;
    busy = 1'b1;
    requests.push_back('{write: write, addr: addr, data: wdata, strb: strb});
    return ticket;
  endfunction

  // Waits for a posted transfer. edge_number is the rising edge, counted from time zero, at
  // which it completed.
  task automatic collect(input longint ticket, output logic [APB_DATA_WIDTH-1:0] rdata,
                         output bit error, output int waits, output longint edge_number);
    while (finished <= ticket) @(negedge clk);
    rdata = result_data[ticket];
    error = result_error[ticket];
    waits = result_waits[ticket];
    edge_number = result_edge[ticket];
    result_data.delete(ticket);
    result_error.delete(ticket);
    result_waits.delete(ticket);
    result_edge.delete(ticket);
  endtask

  // SINGLE TRANSFERS
  // waits counts access cycles with pready low.
  task automatic access (input bit write, input logic [APB_ADDR_WIDTH-1:0] addr,
                         input logic [APB_DATA_WIDTH-1:0] wdata, input logic [3:0] strb,
                         output logic [APB_DATA_WIDTH-1:0] rdata, output bit error,
                         output int waits);
    longint edge_number;
    collect(post(write, addr, wdata, strb), rdata, error, waits, edge_number);
  endtask

  task automatic write(input logic [APB_ADDR_WIDTH-1:0] addr, input logic [APB_DATA_WIDTH-1:0] data,
                       output bit error);
    logic [APB_DATA_WIDTH-1:0] unused;
    int waits;
    access (1'b1, addr, data, 4'b1111, unused, error, waits);
  endtask

  task automatic write_strobe(input logic [APB_ADDR_WIDTH-1:0] addr,
                              input logic [APB_DATA_WIDTH-1:0] data, input logic [3:0] strb,
                              output bit error);
    logic [APB_DATA_WIDTH-1:0] unused;
    int waits;
    access (1'b1, addr, data, strb, unused, error, waits);
  endtask

  task automatic read(input logic [APB_ADDR_WIDTH-1:0] addr, output logic [APB_DATA_WIDTH-1:0] data,
                      output bit error);
    int waits;
    access (1'b0, addr, '0, 4'b0000, data, error, waits);
  endtask

endmodule
