// Corner cases that span units: a correction that moves a packet between two
// valid paths, and unplug in the middle of a USB3 Start-Middle-End sequence
module hu_cov_core
  import hu_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost,
    localparam int unsigned NumP = num_ports(Build)
) (
    input logic            clk,
    input logic            rst,
    input logic [NumP-1:0] link_up,
    input logic            notif_busy
);

  localparam logic [3:0] PdfStart = 4'h4;
  localparam logic [3:0] PdfMiddle = 4'h5;
  localparam logic [3:0] PdfEnd = 4'h6;

  // Header bits 22:16 hold the HopID
  localparam logic [31:0] HopIdBits = 32'h007F_0000;

  for (genvar p = 0; p < NumP; p++) begin : g_port
    logic hopid_moved;
    logic [6:0] raw_hopid;
    logic [6:0] fixed_hopid;
    logic packet_start;
    logic [3:0] pdf;
    logic sme_open_q;
    logic link_up_q;
    logic unplug;

    assign raw_hopid = hu_core.g_port[p].u_lane_rx.s1_hdr_q[22:16];
    assign fixed_hopid = hu_core.g_port[p].u_lane_rx.fixed_hdr.hopid;
    assign hopid_moved = hu_core.g_port[p].u_lane_rx.s1_valid_q &&
        hu_core.g_port[p].u_lane_rx.s1_sop_q && hu_core.g_port[p].u_lane_rx.hec_fixed &&
        ((hu_core.g_port[p].u_lane_rx.flip & HopIdBits) != '0);

    c_correction_between_valid_paths :
    cover property (@(posedge clk) disable iff (rst)
      hopid_moved && hu_core.g_port[p].u_path_tab.valid_q[raw_hopid] &&
      hu_core.g_port[p].u_path_tab.valid_q[fixed_hopid]);

    // Start-Middle-End sequences of the USB3 tunnel arriving on this port
    assign packet_start = hu_core.g_port[p].u_lane_rx.start_good &&
        (hu_core.g_port[p].u_lane_rx.s2_hopid_q != '0);
    assign pdf = hu_core.g_port[p].u_lane_rx.s2_pdf_q;
    assign unplug = link_up_q && !link_up[p];

    always_ff @(posedge clk) begin
      if (rst) begin
        sme_open_q <= 1'b0;
        link_up_q  <= 1'b0;
      end else begin
        link_up_q <= link_up[p];
        if (!link_up[p] || (packet_start && pdf == PdfEnd)) sme_open_q <= 1'b0;
        else if (packet_start && (pdf == PdfStart || pdf == PdfMiddle)) sme_open_q <= 1'b1;
      end
    end

    c_unplug_mid_sme :
    cover property (@(posedge clk) disable iff (rst) unplug && sme_open_q);

    c_unplug_mid_sme_notif_busy :
    cover property (@(posedge clk) disable iff (rst) unplug && sme_open_q && notif_busy);
  end

endmodule
