// One ASAP7 fakeregfile macro

module bw_asap7_regfile_tile #(
    parameter bw_asap7_pkg::regfile_kind_t KIND = '0,
    localparam int unsigned DEPTH = bw_asap7_pkg::REGFILE_DEPTH[KIND],
    localparam int unsigned WIDTH = bw_asap7_pkg::REGFILE_WIDTH[KIND],
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ WIDTH-1:0] wr_mask,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  case (KIND)
    0: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .wmask_in (wr_mask),
          .waddr_in (wr_addr),
          .wdata_in (wr_data)
      );
    end
    1: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .wmask_in (wr_mask),
          .waddr_in (wr_addr),
          .wdata_in (wr_data)
      );
    end
    default:
    begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .wmask_in (wr_mask),
          .waddr_in (wr_addr),
          .wdata_in (wr_data)
      );
    end
  endcase

endmodule
