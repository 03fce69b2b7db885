// L1 tag copy

`include "bsk_defines.vh"

module bsk_l1_tags (
    input  wire                                  clk,
    input  wire                                  rd_en,
    input  wire [             `BSK_L1_SET_W-1:0] rd_set,
    output wire [`BSK_L1_WAYS*`BSK_L1_TAG_W-1:0] rd_tags,
    input  wire                                  wr_en,
    input  wire [             `BSK_L1_SET_W-1:0] wr_set,
    input  wire [             `BSK_L1_WAY_W-1:0] wr_way,
    input  wire [             `BSK_L1_TAG_W-1:0] wr_tag
);

  genvar way;
  generate
    for (way = 0; way < `BSK_L1_WAYS; way = way + 1) begin : g_way
      bsk_ram_1r1w #(
          .DEPTH(`BSK_L1_SETS),
          .WIDTH(`BSK_L1_TAG_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_set),
          .rd_data(rd_tags[way*`BSK_L1_TAG_W+:`BSK_L1_TAG_W]),
          .wr_en  (wr_en && (wr_way == way)),
          .wr_addr(wr_set),
          .wr_data(wr_tag)
      );
    end
  endgenerate

endmodule
