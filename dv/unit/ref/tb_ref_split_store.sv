// Reference model check of a line-crossing store seen early

module tb_ref_split_store;
  import bsk_tb_pkg::*;
  import bsk_mem_pkg::*;
  import bsk_ref_pkg::*;

  localparam logic [47:0] Line = 48'h0000_8000_0980;
  localparam logic [47:0] StoreAddr = 48'h0000_8000_09be;
  localparam logic [63:0] StoreData = 64'hc8ce_5a4f_2552_27c5;
  localparam ssn_t StoreSsn = ssn_t'(5);

  // Report a write of some bytes of the line as the L2 model does
  function automatic void report(bsk_ref_observer observer, bsk_src_e src, int first,
                                 logic [63:0] bytes, int count, longint cycle);
    bsk_mem_write write = new();
    write.src = src;
    write.line = Line;
    write.cycle = cycle;
    write.id = -1;
    write.data = '0;
    write.mask = '0;
    for (int i = 0; i < count; i++) begin
      write.data[8*(first+i)+:8] = bytes[8*i+:8];
      write.mask[first+i] = 1'b1;
    end
    observer.write_seen(write);
  endfunction

  // Report a snoop answer with the whole line, taking bytes 62 and 63 from the unit
  function automatic void snoop_line(bsk_ref_model model, bsk_ref_observer observer,
                                     logic [15:0] top, longint cycle);
    bsk_mem_write write = new();
    write.src = BSK_SRC_SNOOP_DATA;
    write.line = Line;
    write.cycle = cycle;
    write.id = 0;
    write.mask = '1;
    for (int i = 0; i < 62; i++) write.data[8*i+:8] = model.byte_of(Line + 48'(i)).mem_now();
    write.data[8*62+:16] = top;
    observer.write_seen(write);
  endfunction

  // Run the sequence with first_value written to byte 63 ahead of the store
  task automatic run_case(string name, logic [7:0] first_value);
    bsk_ref_model model = new();
    bsk_ref_observer observer = new(model);
    bsk_tb_op store = new();
    logic [7:0] final_value;
    $display("[ref] case %s: agent writes %h to byte 63 before the store", name, first_value);

    // Write bytes 62 and 63 from another agent
    report(observer, BSK_SRC_AGENT, 62, {48'd0, first_value, 8'hd1}, 2, 100);

    // Commit an 8-byte store across lines 0x980 and 0x9c0
    store.prog = 1;
    store.op   = `BSK_OP_STORE;
    store.size = 2'd3;
    store.va   = {16'd0, StoreAddr};
    store.data = StoreData;
    store.ssn  = StoreSsn;
    for (int i = 0; i < 8; i++) store.byte_pa[i] = StoreAddr + 48'(i);
    model.store_commit(store);

    // Show the first half in the snoop data of the line
    snoop_line(model, observer, StoreData[15:0], 200);

    // Write byte 63 twice from other agents
    report(observer, BSK_SRC_AGENT, 63, 64'h5a, 1, 300);
    report(observer, BSK_SRC_AGENT, 63, 64'h12, 1, 320);

    // Complete the store once its second half is written
    model.complete_upto(StoreSsn, 400);

    // Answer a snoop of the refilled line, which holds the agent byte
    snoop_line(model, observer, {8'h12, StoreData[7:0]}, 500);
    final_value = model.byte_of(Line + 48'd63).mem_now();
    if (final_value != 8'h12)
      tb_fail($sformatf(
              "case %s: byte 63 is %h after the agent writes, expected 12", name, final_value));
    $display("[ref] case %s passed", name);
  endtask

  initial begin
    // Check a first value that differs from the store byte
    run_case("distinct", 8'h02);

    // Check a first value equal to the store byte
    run_case("same_value", StoreData[15:8]);

    $display("TEST PASSED");
    $finish;
  end

endmodule
