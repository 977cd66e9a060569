// Tiled RAM testbench, shapes that map to each fakeregfile macro and one with per-bank rows
module ram_tb (
    input logic clk
);

  // 300 x 100 bits, three banks of fakeregfile_128x64, two columns
  logic        deep_write_enable;
  logic [ 8:0] deep_write_addr;
  logic [99:0] deep_write_data;
  logic        deep_read_enable;
  logic [ 8:0] deep_read_addr;
  logic [99:0] deep_read_data;

  arr_ram_1r1w_tiled #(
      .WIDTH(100),
      .DEPTH(300)
  ) deep_ram (
      .clk         (clk),
      .write_enable(deep_write_enable),
      .write_addr  (deep_write_addr),
      .write_data  (deep_write_data),
      .read_enable (deep_read_enable),
      .read_addr   (deep_read_addr),
      .read_data   (deep_read_data)
  );

  // 64 x 70 bits, two columns of fakeregfile_64x64
  logic        middle_write_enable;
  logic [ 5:0] middle_write_addr;
  logic [69:0] middle_write_data;
  logic        middle_read_enable;
  logic [ 5:0] middle_read_addr;
  logic [69:0] middle_read_data;

  arr_ram_1r1w_tiled #(
      .WIDTH(70),
      .DEPTH(64)
  ) middle_ram (
      .clk         (clk),
      .write_enable(middle_write_enable),
      .write_addr  (middle_write_addr),
      .write_data  (middle_write_data),
      .read_enable (middle_read_enable),
      .read_addr   (middle_read_addr),
      .read_data   (middle_read_data)
  );

  // 20 x 250 bits, six columns of fakeregfile_32x46
  logic         shallow_write_enable;
  logic [  4:0] shallow_write_addr;
  logic [249:0] shallow_write_data;
  logic         shallow_read_enable;
  logic [  4:0] shallow_read_addr;
  logic [249:0] shallow_read_data;

  arr_ram_1r1w_tiled #(
      .WIDTH(250),
      .DEPTH(20)
  ) shallow_ram (
      .clk         (clk),
      .write_enable(shallow_write_enable),
      .write_addr  (shallow_write_addr),
      .write_data  (shallow_write_data),
      .read_enable (shallow_read_enable),
      .read_addr   (shallow_read_addr),
      .read_data   (shallow_read_data)
  );

  // 300 x 250 bits, three banks of four fakeregfile_128x64 columns, rows gated per bank
  logic         wide_write_enable;
  logic [  8:0] wide_write_addr;
  logic [249:0] wide_write_data;
  logic         wide_read_enable;
  logic [  8:0] wide_read_addr;
  logic [249:0] wide_read_data;

  arr_ram_1r1w_tiled #(
      .WIDTH(250),
      .DEPTH(300)
  ) wide_ram (
      .clk         (clk),
      .write_enable(wide_write_enable),
      .write_addr  (wide_write_addr),
      .write_data  (wide_write_data),
      .read_enable (wide_read_enable),
      .read_addr   (wide_read_addr),
      .read_data   (wide_read_data)
  );

endmodule
