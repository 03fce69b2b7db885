// L1 data copy

`include "bsk_defines.vh"

module bsk_l1_data (
    input  wire                                        clk,
    input  wire [                   `BSK_L1_BANKS-1:0] bank_en,
    input  wire [                   `BSK_L1_BANKS-1:0] bank_we,
    input  wire [`BSK_L1_BANKS*`BSK_L1_WORD_IDX_W-1:0] bank_addr,
    input  wire [         `BSK_L1_BANKS*`BSK_XLEN-1:0] bank_wdata,
    output wire [         `BSK_L1_BANKS*`BSK_XLEN-1:0] bank_rdata
);

  localparam HALF_DEPTH = 1 << (`BSK_L1_WORD_IDX_W - 1);
  localparam HALF_ADDR_W = `BSK_L1_WORD_IDX_W - 1;

  genvar bank;
  generate
    for (bank = 0; bank < `BSK_L1_BANKS; bank = bank + 1) begin : g_bank
      wire [`BSK_L1_WORD_IDX_W-1:0] addr;
      wire [`BSK_XLEN-1:0] low_rdata;
      wire [`BSK_XLEN-1:0] high_rdata;
      reg high_read_reg;

      assign addr = bank_addr[bank*`BSK_L1_WORD_IDX_W+:`BSK_L1_WORD_IDX_W];

      // Lower 256 words
      bsk_ram_1p #(
          .DEPTH(HALF_DEPTH),
          .WIDTH(`BSK_XLEN)
      ) u_low (
          .clk  (clk),
          .en   (bank_en[bank] && !addr[HALF_ADDR_W]),
          .we   (bank_we[bank]),
          .addr (addr[HALF_ADDR_W-1:0]),
          .wdata(bank_wdata[bank*`BSK_XLEN+:`BSK_XLEN]),
          .rdata(low_rdata)
      );

      // Upper 256 words
      bsk_ram_1p #(
          .DEPTH(HALF_DEPTH),
          .WIDTH(`BSK_XLEN)
      ) u_high (
          .clk  (clk),
          .en   (bank_en[bank] && addr[HALF_ADDR_W]),
          .we   (bank_we[bank]),
          .addr (addr[HALF_ADDR_W-1:0]),
          .wdata(bank_wdata[bank*`BSK_XLEN+:`BSK_XLEN]),
          .rdata(high_rdata)
      );

      // Remember which half was read last
      // This select is not reset. The read data it steers is undefined until
      // the first read, in every RAM view.
      always @(posedge clk) begin
        if (bank_en[bank] && !bank_we[bank]) begin
          high_read_reg <= addr[HALF_ADDR_W];
        end
      end

      assign bank_rdata[bank*`BSK_XLEN+:`BSK_XLEN] = high_read_reg ? high_rdata : low_rdata;
    end
  endgenerate

endmodule
