// ============================================================================
// efe_csr_driver.svh : register port requests and read data
// ============================================================================

localparam logic [CSR_ADDRESS_W-1:0] CSR_CONTROL            = 12'h000;
localparam logic [CSR_ADDRESS_W-1:0] CSR_BLOCKS_PREDICTED   = 12'h100;
localparam logic [CSR_ADDRESS_W-1:0] CSR_OVERRIDES          = 12'h108;
localparam logic [CSR_ADDRESS_W-1:0] CSR_FRONTEND_REDIRECTS = 12'h110;
localparam logic [CSR_ADDRESS_W-1:0] CSR_CORE_REDIRECTS     = 12'h118;
localparam logic [CSR_ADDRESS_W-1:0] CSR_FLUSHES            = 12'h120;
localparam logic [CSR_ADDRESS_W-1:0] CSR_UOP_CACHE_LOOKUPS  = 12'h128;
localparam logic [CSR_ADDRESS_W-1:0] CSR_UOP_CACHE_HITS     = 12'h130;
localparam logic [CSR_ADDRESS_W-1:0] CSR_UOP_CACHE_FILLS    = 12'h138;
localparam logic [CSR_ADDRESS_W-1:0] CSR_FILLS_DROPPED      = 12'h140;
localparam logic [CSR_ADDRESS_W-1:0] CSR_PATH_SWITCHES      = 12'h148;
localparam logic [CSR_ADDRESS_W-1:0] CSR_STREAM_UOPS        = 12'h150;
localparam logic [CSR_ADDRESS_W-1:0] CSR_BUILD_UOPS         = 12'h158;
localparam logic [CSR_ADDRESS_W-1:0] CSR_RENAME_STALLS      = 12'h168;

localparam logic [5:0] CONTROL_ALL        = 6'h3F;
localparam logic [5:0] CONTROL_UOP_CACHE  = 6'h01;
localparam logic [5:0] CONTROL_NEXT_BLOCK = 6'h02;
localparam logic [5:0] CONTROL_INDIRECT   = 6'h10;

class efe_csr_driver;
  csr_request_t                      queued[$];
  logic [CSR_DATA_W-1:0]             data[logic [CSR_ADDRESS_W-1:0]];
  bit                                waiting;
  logic [CSR_ADDRESS_W-1:0]          waiting_address;

  function void write(logic [CSR_ADDRESS_W-1:0] address, logic [CSR_DATA_W-1:0] value);
    csr_request_t request = '0;
    request.valid      = 1'b1;
    request.write      = 1'b1;
    request.address    = address;
    request.write_data = value;
    queued.push_back(request);
  endfunction

  function void read(logic [CSR_ADDRESS_W-1:0] address);
    csr_request_t request = '0;
    request.valid   = 1'b1;
    request.address = address;
    data.delete(address);
    queued.push_back(request);
  endfunction

  function bit idle();
    return queued.size() == 0 && !waiting;
  endfunction

  function void reset();
    queued.delete();
    waiting = 1'b0;
  endfunction

  function csr_request_t cycle(logic ready, csr_response_t response);
    csr_request_t request = '0;
    if (!ready) efe_fail("register port not ready after reset");
    if (waiting) begin
      waiting = 1'b0;
      if (!response.valid) efe_fail("register read gave no response in the next cycle");
      else data[waiting_address] = response.data;
    end else if (response.valid) begin
      efe_fail("register response without a read");
    end
    if (queued.size() != 0 && ready) begin
      request = queued.pop_front();
      if (!request.write) begin
        waiting         = 1'b1;
        waiting_address = request.address;
      end
    end
    return request;
  endfunction
endclass
