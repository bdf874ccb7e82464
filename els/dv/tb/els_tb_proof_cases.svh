// ============================================================================
// els_tb_proof_cases.svh : cases behind the load-side proofs
// ============================================================================

function automatic bit proof_case(string name);
  case (name)
    "proof_data_wake": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

function automatic void proof_case_knobs(string name);
  case (name)
    default: ;
  endcase
endfunction

// ============================================================================
// Store-data wake across the reuse of the store's entry
// ============================================================================
// Several loads park on the data of one store S, and the store queue is full
// behind them. Once the data is in, S commits and drains while the older
// loads still hold the replay slot, and the next store R takes S's entry
// without data. The youngest load must still issue within the wake bound.
// R's data is held back until that load has written back, as it would be if
// R stored the loaded value.
localparam int unsigned DATA_WAKE_LOADS = (LOAD_QUEUE_ENTRIES > 17) ? 17 : LOAD_QUEUE_ENTRIES;

// Wake bound, then the slot register and L1 to writeback
localparam int unsigned DATA_WAKE_LIMIT = LOAD_QUEUE_ENTRIES + 3 + 5;

task automatic proof_data_wake();
  for (int round = 0; round < 4; round++) begin
    longint unsigned address = private_address(round, 8);
    longint unsigned store_position;
    longint unsigned reuse_position;
    longint unsigned last_load;
    longint unsigned loads[$];
    longint unsigned data_cycle;
    int unsigned     waited;
    els_op           youngest;
    els_op           reuse;

    // S, its loads, the stores that fill the queue and R
    store_position = add(new_store(address, 8));
    for (int i = 0; i < DATA_WAKE_LOADS; i++) loads.push_back(add(new_load(address, 8)));
    last_load = loads[loads.size()-1];
    for (int i = 1; i < STORE_QUEUE_ENTRIES; i++) begin
      void'(add(new_store(private_address(8 + round, 8 * (i % 8)), 8)));
    end
    reuse_position = add(new_store(private_address(12 + round, 0), 8));
    wait_dispatched(reuse_position - 1);

    // Address of S, then every load forwards from it and parks on its data
    issue_store(store_position, 0);
    tick(4);
    foreach (loads[i]) begin
      issue_load(loads[i], i % LOAD_PIPES);
      if (i % LOAD_PIPES == LOAD_PIPES - 1) tick();
    end
    tick(6);
    youngest = instance_of(last_load);
    require(youngest != null && !youngest.written_back,
            $sformatf("round %0d: the youngest load did not park on the store data", round));

    issue_data(store_position, 0);
    tick();
    data_cycle = els_cycle;
    waited     = 0;
    while (!youngest.written_back && waited < 4 * DATA_WAKE_LIMIT) begin
      tick();
      waited++;
    end
    reuse = instance_of(reuse_position);
    require(reuse != null && (!youngest.written_back ||
            reuse.dispatch_cycle < youngest.writeback_cycle) &&
            reuse.store_index % STORE_QUEUE_ENTRIES ==
            instance_of(store_position).store_index % STORE_QUEUE_ENTRIES,
            $sformatf("round %0d: the store entry was not reused while the load waited", round));
    $display("MEASURE data wake round %0d: youngest load written back %0d cycles after the data",
             round, youngest.written_back ? youngest.writeback_cycle - data_cycle : waited);
    require(youngest.written_back && youngest.writeback_cycle - data_cycle <= DATA_WAKE_LIMIT,
            $sformatf("round %0d: youngest load not written back within %0d cycles of the data",
                      round, DATA_WAKE_LIMIT));
    finish_case();
  end
endtask

task automatic run_proof_case(string name);
  case (name)
    "proof_data_wake": fork proof_data_wake(); join
    default: els_fail($sformatf("no proof case %s", name));
  endcase
endtask
