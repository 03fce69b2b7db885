// One-read one-write harness
module tb_ram_1r1w_harness #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    parameter int CYCLES = 1000,
    parameter string NAME = ""
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);

  logic rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;

  logic [WIDTH-1:0] reference[DEPTH];
  logic [WIDTH-1:0] expected;
  logic [ADDR_WIDTH-1:0] next_rd_addr;
  bit expected_valid;
  bit preloaded;
  int preload_index;
  int traffic_cycles;
  int reads;
  int writes;
  int collisions;
  int hold_checks;

  bsk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // Draw a random word
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [31:0] chunk = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (bit_index % 32 == 0) begin
        chunk = $urandom;
      end
      word[bit_index] = chunk[bit_index%32];
    end
    return word;
  endfunction

  // Check and drive the ports every cycle
  initial begin
    rd_en <= 1'b0;
    rd_addr <= '0;
    wr_en <= 1'b0;
    wr_addr <= '0;
    wr_data <= '0;
    done <= 1'b0;
    expected = '0;
    expected_valid = 1'b0;
    preloaded = 1'b0;
    preload_index = 0;
    traffic_cycles = 0;
    reads = 0;
    writes = 0;
    collisions = 0;
    hold_checks = 0;
    wait (rst_n === 1'b1);

    forever begin
      @(posedge clk);

      // Check the read port
      if (expected_valid) begin
        if (rd_data !== expected) begin
          $fatal(1, "%s: read data %h, expected %h", NAME, rd_data, expected);
        end
        if (!rd_en) begin
          hold_checks++;
        end
      end

      // Apply this edge to the reference, reading before writing
      if (rd_en) begin
        expected = reference[rd_addr];
        expected_valid = 1'b1;
        reads++;
      end
      if (wr_en) begin
        reference[wr_addr] = wr_data;
        writes++;
      end
      if (rd_en && wr_en && rd_addr == wr_addr) begin
        collisions++;
      end

      // Drive the next cycle
      if (!preloaded) begin
        rd_en   <= 1'b0;
        wr_en   <= 1'b1;
        wr_addr <= ADDR_WIDTH'(preload_index);
        wr_data <= random_word();
        preload_index++;
        preloaded = (preload_index == DEPTH);
      end else if (traffic_cycles < CYCLES) begin
        next_rd_addr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
        rd_en   <= ($urandom_range(99) < 60);
        rd_addr <= next_rd_addr;
        wr_en   <= ($urandom_range(99) < 60);
        if ($urandom_range(3) == 0) begin
          wr_addr <= next_rd_addr;
        end else begin
          wr_addr <= ADDR_WIDTH'($urandom_range(DEPTH - 1));
        end
        wr_data <= random_word();
        traffic_cycles++;
      end else begin
        rd_en <= 1'b0;
        wr_en <= 1'b0;
        if (!done) begin
          $display("%s: %0d reads, %0d writes, %0d same-address collisions, %0d hold checks", NAME,
                   reads, writes, collisions, hold_checks);
        end
        done <= 1'b1;
      end
    end
  end

endmodule
