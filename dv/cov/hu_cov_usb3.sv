// USB3 item kinds each way and data packet sizes at the USB3 adapter
module hu_cov_usb3
  import hu_pkg::*;
(
    input logic       clk,
    input logic       rst,
    input logic       in_take,
    input logic       in_sop,
    input logic       in_eop,
    input logic [3:0] in_kind,
    input logic [5:0] in_bytes,
    input logic       out_take,
    input logic       out_sop,
    input logic [3:0] out_kind,
    input logic       remote_term
);

  localparam bit In = 1'b0;
  localparam bit Out = 1'b1;

  logic [10:0] data_bytes_q;
  logic [10:0] data_bytes;

  covergroup cg_usb3_item with function sample (bit valid, bit dir, logic [3:0] kind);
    cp_dir: coverpoint dir iff (valid) {bins in_ = {In}; bins out = {Out};}
    cp_kind: coverpoint kind iff (valid) {
      bins lfps = {U3Lfps};
      bins ordered_set = {U3OrdSet};
      bins link_command = {U3LinkCmd};
      bins header = {U3Header};
      bins data = {U3DataStart};
      bins nullified_dph = {U3NullDph};
      bins pm = {U3Pm};
    }
    x_dir_kind: cross cp_dir, cp_kind iff (valid);
  endgroup

  // Whole data packet bytes, DPH and CRC included
  covergroup cg_usb3_data_size with function sample (bit valid, logic [10:0] size);
    cp_size: coverpoint size iff (valid) {
      bins size_17 = {17};
      bins size_256 = {256};
      bins size_257 = {257};
      bins size_512 = {512};
      bins size_1044 = {1044};
    }
  endgroup

  cg_usb3_item cover_item = new();
  cg_usb3_data_size cover_size = new();

  assign data_bytes = (in_sop ? 11'd0 : data_bytes_q) + 11'(in_bytes);

  always_ff @(posedge clk) begin
    if (rst) data_bytes_q <= '0;
    else if (in_take) data_bytes_q <= data_bytes;
  end

  always @(posedge clk) begin
    cover_item.sample(!rst && in_take && in_sop, In, in_kind);
    cover_item.sample(!rst && out_take && out_sop, Out, out_kind);
    cover_size.sample(!rst && in_take && in_eop && in_kind == U3DataStart, data_bytes);
  end

  c_remote_termination :
  cover property (@(posedge clk) disable iff (rst) $rose(remote_term));

endmodule
