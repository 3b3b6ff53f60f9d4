// Packet types into and out of each adapter type, seen at the crossbar
module hu_cov_xbar
  import hu_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost,
    localparam int unsigned NumXp = num_xbar_ports(Build)
) (
    input logic clk,
    input logic rst
);

  localparam bit In = 1'b0;
  localparam bit Out = 1'b1;

  // Control packet types, by direction
  covergroup cg_pdf_control with function sample (bit valid, bit dir, logic [3:0] pdf);
    cp_dir: coverpoint dir iff (valid) {bins in_ = {In}; bins out = {Out};}
    cp_pdf: coverpoint pdf iff (valid) {bins pdf[] = {[4'h1 : 4'h8]};}
    x_dir_pdf: cross cp_dir, cp_pdf iff (valid);
  endgroup

  covergroup cg_pdf_lane_control with function sample (bit valid, bit dir, logic [3:0] pdf);
    cp_dir: coverpoint dir iff (valid) {bins in_ = {In}; bins out = {Out};}
    cp_pdf: coverpoint pdf iff (valid) {bins pdf[] = {[4'h1 : 4'h8]};}
    x_dir_pdf: cross cp_dir, cp_pdf iff (valid);
  endgroup

  covergroup cg_pdf_hia with function sample (bit valid, bit dir, logic [3:0] pdf);
    cp_dir: coverpoint dir iff (valid) {bins in_ = {In}; bins out = {Out};}
    cp_pdf: coverpoint pdf iff (valid) {bins pdf[] = {[4'h1 : 4'h8]};}
    x_dir_pdf: cross cp_dir, cp_pdf iff (valid);
  endgroup

  // USB3 packet types on tunneled paths
  covergroup cg_pdf_lane_tunnel with function sample (bit valid, bit dir, logic [3:0] pdf);
    cp_dir: coverpoint dir iff (valid) {bins in_ = {In}; bins out = {Out};}
    cp_pdf: coverpoint pdf iff (valid) {bins pdf[] = {[4'h0 : 4'h7], 4'hE};}
    x_dir_pdf: cross cp_dir, cp_pdf iff (valid);
  endgroup

  covergroup cg_pdf_usb3_down with function sample (bit valid, bit dir, logic [3:0] pdf);
    cp_dir: coverpoint dir iff (valid) {bins in_ = {In}; bins out = {Out};}
    cp_pdf: coverpoint pdf iff (valid) {bins pdf[] = {[4'h0 : 4'h7], 4'hE};}
    x_dir_pdf: cross cp_dir, cp_pdf iff (valid);
  endgroup

  covergroup cg_pdf_usb3_up with function sample (bit valid, bit dir, logic [3:0] pdf);
    cp_dir: coverpoint dir iff (valid) {bins in_ = {In}; bins out = {Out};}
    cp_pdf: coverpoint pdf iff (valid) {bins pdf[] = {[4'h0 : 4'h7], 4'hE};}
    x_dir_pdf: cross cp_dir, cp_pdf iff (valid);
  endgroup

  for (genvar x = 0; x < NumXp; x++) begin : g_port
    localparam adp_role_e Role = adp_role(Build, xbar_adapter(Build, x));

    logic in_start;
    logic out_start;
    pkt_desc_t in_desc;
    pkt_desc_t out_desc;

    // A packet enters at its buffer read and leaves at the egress
    assign in_start  = hu_xbar.rd[x].valid && hu_xbar.rd[x].ready && hu_xbar.rd[x].sop;
    assign in_desc   = hu_xbar.rd[x].desc;
    assign out_start = hu_xbar.egr[x].valid && hu_xbar.egr[x].sop;
    assign out_desc  = hu_xbar.egr[x].desc;

    if (Role == RoleControl) begin : g_control
      cg_pdf_control cover_pdf = new();
      always @(posedge clk) begin
        cover_pdf.sample(!rst && in_start, In, in_desc.pdf);
        cover_pdf.sample(!rst && out_start, Out, out_desc.pdf);
      end
    end else if (Role == RoleLane0) begin : g_lane
      cg_pdf_lane_control cover_control = new();
      cg_pdf_lane_tunnel  cover_tunnel = new();
      always @(posedge clk) begin
        cover_control.sample(!rst && in_start && in_desc.in_hopid == '0, In, in_desc.pdf);
        cover_tunnel.sample(!rst && in_start && in_desc.in_hopid != '0, In, in_desc.pdf);
        cover_control.sample(!rst && out_start && out_desc.out_hopid == '0, Out, out_desc.pdf);
        cover_tunnel.sample(!rst && out_start && out_desc.out_hopid != '0, Out, out_desc.pdf);
      end
    end else if (Role == RoleHia) begin : g_hia
      cg_pdf_hia cover_pdf = new();
      always @(posedge clk) begin
        cover_pdf.sample(!rst && in_start && in_desc.in_hopid == '0, In, in_desc.pdf);
        cover_pdf.sample(!rst && out_start && out_desc.out_hopid == '0, Out, out_desc.pdf);
      end
    end else if (Role == RoleUsb3Down) begin : g_usb3_down
      cg_pdf_usb3_down cover_pdf = new();
      always @(posedge clk) begin
        cover_pdf.sample(!rst && in_start, In, in_desc.pdf);
        cover_pdf.sample(!rst && out_start, Out, out_desc.pdf);
      end
    end else if (Role == RoleUsb3Up) begin : g_usb3_up
      cg_pdf_usb3_up cover_pdf = new();
      always @(posedge clk) begin
        cover_pdf.sample(!rst && in_start, In, in_desc.pdf);
        cover_pdf.sample(!rst && out_start, Out, out_desc.pdf);
      end
    end
  end

endmodule
