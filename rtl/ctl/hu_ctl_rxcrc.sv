// CRC-32 check of control packets arriving one beat per cycle. The last DW
// of a packet is its CRC and every DW before it is covered. Because the CRC
// is linear, a last beat with k covered DWs is moved to the end of a zeroed
// beat, the 256-bit data term is taken as for a full beat, and only the
// state term uses k. The result comes out five cycles after the last beat.
module hu_ctl_rxcrc
  import hu_pkg::*;
#(
    parameter int unsigned TagBits = 8
) (
    input logic clk,
    input logic rst,
    input logic flush,

    input logic                in_valid,
    input logic                in_sop,
    input logic                in_eop,
    input beat_t               in_data,
    input len_t                in_len,
    input logic  [TagBits-1:0] in_tag,

    output logic               out_valid,
    output logic               out_ok,
    output logic [       31:0] out_crc,
    output logic [TagBits-1:0] out_tag,
    output logic               busy_next
);

  localparam int unsigned DwBits = 32;
  localparam int unsigned KBits = $clog2(BeatDws + 1);
  localparam int unsigned PartDws = 4;
  localparam int unsigned Wholes = BeatDws / PartDws + 1;

  function automatic logic [31:0] reflect32(input logic [31:0] value);
    logic [31:0] result;
    for (int i = 0; i < 32; i++) result[i] = value[31-i];
    return result;
  endfunction

  localparam logic [31:0] PolyRefl = reflect32(Crc32Poly);

  typedef logic [31:0][31:0] state_rows_t;
  typedef logic [BeatDws:0][31:0][31:0] zero_rows_t;
  typedef logic [31:0][BeatBits-1:0] beat_rows_t;
  typedef logic [BeatDws:0][31:0] zero_terms_t;

  // One DW, byte 0 (bits 31:24) first and each byte least significant bit
  // first. Only the matrices below are built with it.
  function automatic logic [31:0] feed_dw(input logic [31:0] state, input logic [31:0] dw);
    logic [31:0] s;
    s = state;
    for (int b = 3; b >= 0; b--) begin
      for (int i = 0; i < 8; i++) begin
        if (s[0] ^ dw[8*b+i]) s = (s >> 1) ^ PolyRefl;
        else s = s >> 1;
      end
    end
    return s;
  endfunction

  // Data term of a whole beat from a zero state: bit i is the parity of the
  // beat bits set in row i
  function automatic beat_rows_t data_rows();
    beat_rows_t        rows;
    beat_t             unit;
    logic       [31:0] s;
    rows = '0;
    for (int b = 0; b < BeatBits; b++) begin
      unit = '0;
      unit[b] = 1'b1;
      s = '0;
      for (int j = 0; j < BeatDws; j++) s = feed_dw(s, unit[DwBits*j+:DwBits]);
      for (int i = 0; i < 32; i++) rows[i][b] = s[i];
    end
    return rows;
  endfunction

  // State term after k zero DWs, k = 0 to BeatDws
  function automatic zero_rows_t zero_rows();
    zero_rows_t rows;
    logic [31:0] s;
    for (int j = 0; j < 32; j++) begin
      s = 32'd1 << j;
      for (int k = 0; k <= BeatDws; k++) begin
        for (int i = 0; i < 32; i++) rows[k][i][j] = s[i];
        s = feed_dw(s, '0);
      end
    end
    return rows;
  endfunction

  localparam beat_rows_t DataRows = data_rows();
  localparam zero_rows_t ZeroRows = zero_rows();

  function automatic logic [31:0] state_step(input state_rows_t rows, input logic [31:0] state);
    logic [31:0] result;
    for (int i = 0; i < 32; i++) result[i] = ^(rows[i] & state);
    return result;
  endfunction

  // Initial value moved through k zero DWs
  function automatic zero_terms_t init_terms();
    zero_terms_t terms;
    for (int k = 0; k <= BeatDws; k++) terms[k] = state_step(ZeroRows[k], Crc32Init);
    return terms;
  endfunction

  localparam zero_terms_t InitTerms = init_terms();

  logic unused_len_bits;
  logic [6:0] dws_q;
  logic [6:0] dws;
  logic [2:0] last_lane;
  logic [KBits-1:0] k;

  logic s1_valid_q;
  logic s1_first_q;
  logic s1_last_q;
  logic [BeatDws:0] s1_zeros_q;
  beat_t s1_data_q;
  logic [31:0] s1_crc_q;
  logic [TagBits-1:0] s1_tag_q;

  logic s2_valid_q;
  logic s2_first_q;
  logic s2_last_q;
  logic [BeatDws:0] s2_zeros_q;
  logic [31:0] s2_term_q;
  logic [31:0] s2_crc_q;
  logic [TagBits-1:0] s2_tag_q;

  logic [31:0] run_q;
  logic [31:0] base;
  logic [PartDws-1:0] part_sel;
  logic [Wholes-1:0] whole_sel;
  logic [31:0] part;

  logic s3_last_q;
  logic [31:0] s3_part_q;
  logic [Wholes-1:0] s3_whole_q;
  logic [31:0] s3_term_q;
  logic [31:0] s3_crc_q;
  logic [TagBits-1:0] s3_tag_q;
  logic [31:0] shifted;

  logic s4_last_q;
  logic [31:0] s4_state_q;
  logic [31:0] s4_crc_q;
  logic [TagBits-1:0] s4_tag_q;
  logic [31:0] init_term;

  // Stage 0: DWs of the packet, covered DWs on this beat, CRC lane
  always_ff @(posedge clk) begin
    if (in_valid && in_sop) dws_q <= 7'(in_len[8:2]);
  end

  // Control packets are whole DWs
  assign unused_len_bits = ^in_len[1:0];
  assign dws = in_sop ? 7'(in_len[8:2]) : dws_q;
  assign last_lane = 3'(dws - 7'd1);
  assign k = in_eop ? KBits'(last_lane) : KBits'(BeatDws);

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_first_q <= in_sop;
    s1_last_q  <= in_eop;
    s1_zeros_q <= (BeatDws + 1)'(1) << k;
    s1_data_q  <= in_data << (DwBits * (BeatDws - int'(k)));
    s1_crc_q   <= in_data[DwBits*last_lane+:DwBits];
    s1_tag_q   <= in_tag;
  end

  // Stage 1: data term, with the initial value's share on a first beat
  always_comb begin
    init_term = '0;
    for (int j = 0; j <= BeatDws; j++) begin
      if (s1_zeros_q[j]) init_term = init_term | InitTerms[j];
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s2_first_q <= s1_first_q;
    s2_last_q  <= s1_last_q;
    s2_zeros_q <= s1_zeros_q;
    for (int i = 0; i < 32; i++) begin
      s2_term_q[i] <= (^(DataRows[i] & s1_data_q)) ^ (s1_first_q && init_term[i]);
    end
    s2_crc_q <= s1_crc_q;
    s2_tag_q <= s1_tag_q;
  end

  // Stage 2: the state over whole beats runs in a loop of one matrix step.
  // A last beat moves the state by k zero DWs in two parts instead, k mod 4
  // here and the multiple of 4 in stage 3, to keep both stages short.
  always_ff @(posedge clk) begin
    if (s2_valid_q && !s2_last_q) begin
      if (s2_first_q) run_q <= s2_term_q;
      else run_q <= state_step(ZeroRows[BeatDws], run_q) ^ s2_term_q;
    end
  end

  assign base = s2_first_q ? '0 : run_q;
  always_comb begin
    part_sel  = '0;
    whole_sel = '0;
    for (int m = 0; m <= BeatDws; m++) begin
      part_sel[m%PartDws]  = part_sel[m%PartDws] || s2_zeros_q[m];
      whole_sel[m/PartDws] = whole_sel[m/PartDws] || s2_zeros_q[m];
    end
  end

  always_comb begin
    part = '0;
    for (int j = 0; j < PartDws; j++) begin
      if (part_sel[j]) part = part | state_step(ZeroRows[j], base);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      s3_last_q <= 1'b0;
    end else begin
      s3_last_q <= s2_valid_q && s2_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q && s2_last_q) begin
      s3_part_q  <= part;
      s3_whole_q <= whole_sel;
      s3_term_q  <= s2_term_q;
      s3_crc_q   <= s2_crc_q;
      s3_tag_q   <= s2_tag_q;
    end
  end

  // Stage 3: the rest of the shift, a multiple of PartDws zero DWs
  always_comb begin
    shifted = '0;
    for (int j = 0; j < Wholes; j++) begin
      if (s3_whole_q[j]) shifted = shifted | state_step(ZeroRows[j*PartDws], s3_part_q);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      s4_last_q <= 1'b0;
    end else begin
      s4_last_q <= s3_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_last_q) begin
      s4_state_q <= shifted ^ s3_term_q;
      s4_crc_q   <= s3_crc_q;
      s4_tag_q   <= s3_tag_q;
    end
  end

  // A packet is somewhere in the pipeline in the next cycle
  assign busy_next = !rst && !flush &&
      (in_valid || s1_valid_q || (s2_valid_q && s2_last_q) || s3_last_q || s4_last_q);

  // Stage 4: compare
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s4_last_q;
    end
  end

  always_ff @(posedge clk) begin
    out_ok  <= ((s4_state_q ^ Crc32XorOut) == s4_crc_q);
    out_crc <= s4_crc_q;
    out_tag <= s4_tag_q;
  end

endmodule
