// AXI4-LITE MANAGER
class ero_axil_manager;
  virtual ero_axil_if vif;
  ero_random rng;
  int unsigned response_delay_max = 3;  // cycles before bready or rready
  longint unsigned cycle;  // rising edges so far, stepped at the falling edge after each
  longint unsigned write_cycle[bit [15:0]];  // last write accepted at each address
  longint unsigned request_cycle;  // edge at which the last access's request was taken
  longint unsigned response_cycle;  // edge at which its response was taken
  longint unsigned response_first;  // first edge at which its response was valid
  bit aborted;  // the last access was cut by a reset and has no response
  local bit busy;

  function new(virtual ero_axil_if vif, ero_random rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  task init();
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.bready  = 1'b0;
    vif.arvalid = 1'b0;
    vif.rready  = 1'b0;
    fork
      forever begin
        @(posedge vif.clk);
        @(negedge vif.clk);
        cycle++;
      end
    join_none
  endtask

  local task acquire();
    while (busy) @(posedge vif.clk);
    busy = 1'b1;
    aborted = 1'b0;
  endtask

  // Every request and response signal drops at once, so none is high at the
  // next edge of the reset; the access has no response.
  local function void abort();
    vif.awvalid = 1'b0;
    vif.wvalid = 1'b0;
    vif.arvalid = 1'b0;
    vif.bready = 1'b0;
    vif.rready = 1'b0;
    aborted = 1'b1;
    busy = 1'b0;
  endfunction

  // Number of the rising edge being handled; the counter steps half a cycle later
  local function longint unsigned edge_cycle();
    return cycle + 1;
  endfunction

  // Address and data go out together or either one first
  task write(bit [15:0] address, bit [31:0] data, output bit [1:0] resp,
             input bit [3:0] strobe = 4'hF);
    bit address_done;
    bit data_done;
    int unsigned order = 32'(rng.range(0, 2));

    resp = 2'b11;
    acquire();
    @(negedge vif.clk);
    vif.awaddr = address;
    vif.wdata = data;
    vif.wstrb = strobe;
    vif.awvalid = order != 2;
    vif.wvalid = order != 1;
    address_done = 1'b0;
    data_done = 1'b0;
    while (!(address_done && data_done)) begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        abort();
        return;
      end
      if (vif.awvalid && vif.awready) address_done = 1'b1;
      if (vif.wvalid && vif.wready) data_done = 1'b1;
      if (address_done && data_done) begin
        request_cycle = edge_cycle();
        write_cycle[address] = request_cycle;
      end
      @(negedge vif.clk);
      vif.awvalid = !address_done;
      vif.wvalid  = !data_done;
    end

    response_first = 0;
    repeat (rng.range(
        0, response_delay_max
    )) begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        abort();
        return;
      end
      if (vif.bvalid && response_first == 0) response_first = edge_cycle();
      @(negedge vif.clk);
    end
    vif.bready = 1'b1;
    do begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        abort();
        return;
      end
    end while (!vif.bvalid);
    response_cycle = edge_cycle();
    if (response_first == 0) response_first = response_cycle;
    resp = vif.bresp;
    @(negedge vif.clk);
    vif.bready = 1'b0;
    busy = 1'b0;
  endtask

  task read(bit [15:0] address, output bit [31:0] data, output bit [1:0] resp);
    data = '0;
    resp = 2'b11;
    acquire();
    @(negedge vif.clk);
    vif.araddr  = address;
    vif.arvalid = 1'b1;
    do begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        abort();
        return;
      end
    end while (!vif.arready);
    request_cycle = edge_cycle();
    @(negedge vif.clk);
    vif.arvalid = 1'b0;

    response_first = 0;
    repeat (rng.range(
        0, response_delay_max
    )) begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        abort();
        return;
      end
      if (vif.rvalid && response_first == 0) response_first = edge_cycle();
      @(negedge vif.clk);
    end
    vif.rready = 1'b1;
    do begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        abort();
        return;
      end
    end while (!vif.rvalid);
    response_cycle = edge_cycle();
    if (response_first == 0) response_first = response_cycle;
    data = vif.rdata;
    resp = vif.rresp;
    @(negedge vif.clk);
    vif.rready = 1'b0;
    busy = 1'b0;
  endtask
endclass
