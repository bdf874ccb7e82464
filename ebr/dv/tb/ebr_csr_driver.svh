// ============================================================================
// ebr_csr_driver.svh : register port driver
// ============================================================================

localparam int unsigned CSR_CONTROL         = 12'h000;
localparam int unsigned CSR_NULL_PAGE_LIMIT = 12'h008;
localparam int unsigned CSR_THRESHOLDS      = 12'h010;
localparam int unsigned CSR_MISPREDICTS     = 12'h100;
localparam int unsigned CSR_RESTORES        = 12'h108;
localparam int unsigned CSR_WALKS           = 12'h110;
localparam int unsigned CSR_EARLY           = 12'h118;
localparam int unsigned CSR_EARLY_CONFIRMED = 12'h120;
localparam int unsigned CSR_EARLY_UNDONE    = 12'h128;
localparam int unsigned CSR_FALSE_ALARMS    = 12'h130;
localparam int unsigned CSR_EVENTS_DROPPED  = 12'h138;
localparam int unsigned CSR_NO_RECORD       = 12'h140;
localparam int unsigned CSR_COUNTERS        = 9;

class ebr_csr_driver;
  ebr_knobs             knobs;
  ebr_random            random;
  ebr_pkg::csr_request_t queue[$];

  // read issued in the last cycle, answered in this one
  bit                   read_outstanding;
  int unsigned          read_address;
  logic [63:0]          last_data[int];

  int unsigned          reads;
  int unsigned          writes;
  int unsigned          responses;
  int unsigned          random_requests;
  int unsigned          stalled_cycles;

  function new(ebr_knobs knobs, ebr_random random);
    this.knobs  = knobs;
    this.random = random;
    reset();
  endfunction

  function void reset();
    queue.delete();
    read_outstanding = 1'b0;
  endfunction

  function bit idle();
    return queue.size() == 0 && !read_outstanding;
  endfunction

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  function void write(int unsigned address, logic [63:0] data);
    ebr_pkg::csr_request_t request = '0;
    request.valid      = 1'b1;
    request.write      = 1'b1;
    request.address    = ebr_pkg::CSR_ADDRESS_W'(address);
    request.write_data = data;
    queue.push_back(request);
  endfunction

  function void read(int unsigned address);
    ebr_pkg::csr_request_t request = '0;
    request.valid   = 1'b1;
    request.address = ebr_pkg::CSR_ADDRESS_W'(address);
    queue.push_back(request);
  endfunction

  function int unsigned counter_address(int unsigned number);
    return CSR_MISPREDICTS + 8 * number;
  endfunction

  // Mostly mapped addresses, with some unmapped and misaligned ones
  function ebr_pkg::csr_request_t random_request();
    ebr_pkg::csr_request_t request = '0;
    int unsigned           pick    = random.below(100);
    request.valid = 1'b1;
    request.write = random.chance(350);
    if (pick < 15)      request.address = ebr_pkg::CSR_ADDRESS_W'(CSR_CONTROL);
    else if (pick < 25) request.address = ebr_pkg::CSR_ADDRESS_W'(CSR_NULL_PAGE_LIMIT);
    else if (pick < 35) request.address = ebr_pkg::CSR_ADDRESS_W'(CSR_THRESHOLDS);
    else if (pick < 90) request.address = ebr_pkg::CSR_ADDRESS_W'(counter_address(
                                              random.below(CSR_COUNTERS)));
    else if (pick < 95) request.address = ebr_pkg::CSR_ADDRESS_W'(random.below(4096));
    else                request.address = ebr_pkg::CSR_ADDRESS_W'(8 * random.below(512) + 4);

    // Configuration writes keep early recovery mostly on, so the traffic
    // still exercises the tables.
    case (int'(request.address))
      CSR_CONTROL: begin
        request.write_data[0]    = random.chance(850);
        request.write_data[15:8] = random.chance(700) ? 8'hFF : 8'(random.next64());
        if (random.chance(100)) request.write_data[63:16] = 48'(random.next64());
      end
      CSR_NULL_PAGE_LIMIT: begin
        request.write_data = random.chance(800) ? 64'(random.range(1, 16) * 256) :
                                                  random.next64();
      end
      CSR_THRESHOLDS: begin
        request.write_data[3:0]  = 4'(random.below(6));
        request.write_data[11:8] = 4'(random.below(16));
        if (random.chance(100)) request.write_data[63:12] = 52'(random.next64());
      end
      default: begin
        request.write_data = random.chance(500) ? 64'(random.below(1000)) :
                                                  random.next64();
      end
    endcase
    return request;
  endfunction

  // --------------------------------------------------------------------------
  // One cycle
  // --------------------------------------------------------------------------
  function void cycle(bit ready, ebr_pkg::csr_response_t response,
                      output ebr_pkg::csr_request_t request);
    request = '0;

    if (read_outstanding) begin
      if (response.valid !== 1'b1) begin
        ebr_fail($sformatf("register read of %h gave no response in the next cycle",
                           read_address));
      end else begin
        last_data[read_address] = response.data;
        responses++;
      end
    end else if (response.valid === 1'b1) begin
      ebr_fail("register response with no read outstanding");
    end
    read_outstanding = 1'b0;

    if (!ready) begin
      if (queue.size() > 0) stalled_cycles++;
      return;
    end
    if (queue.size() > 0) begin
      request = queue.pop_front();
    end else if (random.chance(knobs.csr_permille)) begin
      request = random_request();
      random_requests++;
    end
    if (!request.valid) return;

    if (request.write) begin
      writes++;
    end else begin
      reads++;
      read_outstanding = 1'b1;
      read_address     = int'(request.address);
    end
  endfunction
endclass
