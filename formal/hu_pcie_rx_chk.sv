// Packets a PCIe adapter presents to its port against the segments it was given
module hu_pcie_rx_chk
  import hu_pkg::*;
  import hu_own_pkg::*;
(
    input logic      clk,
    input logic      rst,
    input logic      clear,
    input logic      egr_valid,
    input logic      egr_sop,
    input logic      egr_eop,
    input beat_t     egr_data,
    input pkt_desc_t egr_desc,
    input logic      egr_poison,

    input logic         out_valid,
    input logic         out_sop,
    input logic         out_eop,
    input logic         out_kind,
    input logic  [12:0] out_len,
    input beat_t        out_data,
    input logic  [ 4:0] out_last,
    input logic         out_nullify,

    // head merge output inside the unit
    input logic      m_valid,
    input logic      m_ready,
    input logic      m_sop,
    input logic      m_eop,
    input beat_t     m_data,
    input pkt_desc_t m_desc,
    input logic      m_poison
);

  // A packet that is not one of these cannot touch an open TLP
  function automatic logic bears_data(input logic [3:0] pdf, input int len, input logic poison);
    return pdf == 4'(PcieTlp) || pdf == 4'(PcieNext) || (pdf == 4'(PcieEdb) && (len == 4 || poison));
  endfunction

  function automatic logic [7:0] beat_byte(input beat_t beat, input int index);
    return beat[(index/4)*32+31-8*(index%4)-:8];
  endfunction

  // Tunneled packets that bear data, oldest first, with their payload bytes
  // in one flat queue. log_start counts from the first byte ever logged.
  logic [7:0] log_bytes    [$];
  logic [3:0] log_pdf      [$];
  int         log_len      [$];
  logic       log_poison   [$];
  int         log_start    [$];
  int         log_base;

  logic [7:0] in_bytes     [$];
  logic [3:0] in_pdf;
  int         in_len;
  logic       in_poison;

  // Packet presented to the port, checked in the cycle after its end so
  // that a segment ending in the same cycle is in the log
  logic [7:0] got_bytes    [$];
  logic       got_open;
  logic       done_valid;
  logic       done_kind;
  logic       done_nullify;
  int         done_len;
  int         done_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      got_open   <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      done_valid <= 1'b0;
      if (out_valid) begin
        if (out_sop) begin
          got_bytes.delete();
          done_kind <= out_kind;
          done_len  <= int'(out_len);
        end
        for (int b = 0; b < BeatBytes; b++)
        if (!out_eop || b <= int'(out_last)) got_bytes.push_back(beat_byte(out_data, b));
        got_open <= !out_eop;
        if (out_eop) begin
          done_valid   <= 1'b1;
          done_nullify <= out_nullify;
          done_count   <= got_bytes.size();
        end
      end
    end
  end

  // First 3h from the front of the log whose chain of segments, one tag in
  // order with the lengths they should have, carries exactly these bytes
  function automatic int find_chain();
    for (int i = 0; i < log_pdf.size(); i++) begin
      logic [31:0] first;
      logic kind;
      logic [3:0] tag;
      int len, pos, index, entry;
      logic ok;
      if (log_pdf[i] != 4'(PcieTlp) || log_poison[i] || log_len[i] < 4) continue;
      for (int j = 0; j < 4; j++) first[31-8*j-:8] = log_bytes[log_start[i]-log_base+j];
      kind = first[31];
      tag  = first[27:24];
      len  = int'(first[12:0]);
      if (kind != done_kind || len != done_len || len == 0) continue;
      ok = 1'b1;
      pos = 0;
      index = 0;
      entry = i;
      while (ok && pos < len) begin
        int carry;
        carry = (len - pos < PcieSegBytes) ? len - pos : PcieSegBytes;
        if (entry >= log_pdf.size() || log_poison[entry] || log_len[entry] != 4 + carry) begin
          ok = 1'b0;
        end else begin
          if (index != 0) begin
            logic [31:0] seg;
            for (int j = 0; j < 4; j++) seg[31-8*j-:8] = log_bytes[log_start[entry]-log_base+j];
            if (log_pdf[entry] != 4'(PcieNext) || seg[27:24] != tag || int'(seg[4:0]) != index)
              ok = 1'b0;
          end
          for (int j = 0; ok && j < carry; j++)
          if (log_bytes[log_start[entry]-log_base+4+j] !== got_bytes[pos+j]) ok = 1'b0;
        end
        pos += carry;
        index++;
        entry++;
      end
      if (ok) return i;
    end
    return -1;
  endfunction

  // The unit registers the router clear, so a packet that ends within a few
  // cycles of it may still come from segments the log has already dropped
  logic [2:0] clear_seen;

  always_ff @(posedge clk) begin
    if (rst) clear_seen <= '0;
    else clear_seen <= {clear_seen[1:0], clear};
  end

  int   chain;
  logic chain_found;
  logic judged;

  always_comb begin
    chain  = -1;
    judged = done_valid && !done_nullify && clear_seen == '0 && !clear;
    if (judged && done_count == done_len) chain = find_chain();
    chain_found = chain >= 0;
  end

  // A matched chain and everything older leave the log first, so a later
  // packet can only match segments that came after it. Then the beat of
  // this cycle is taken in.
  always_ff @(posedge clk) begin
    int base;
    logic [3:0] pdf;
    int len;
    logic poison;
    if (rst || clear) begin
      log_bytes.delete();
      log_pdf.delete();
      log_len.delete();
      log_poison.delete();
      log_start.delete();
      in_bytes.delete();
      log_base <= 0;
    end else begin
      base = log_base;
      if (chain_found) begin
        int drop;
        drop = (chain + 1 < log_start.size()) ? log_start[chain+1] - base : log_bytes.size();
        for (int k = 0; k <= chain; k++) begin
          void'(log_pdf.pop_front());
          void'(log_len.pop_front());
          void'(log_poison.pop_front());
          void'(log_start.pop_front());
        end
        for (int k = 0; k < drop; k++) void'(log_bytes.pop_front());
        base += drop;
      end
      log_base <= base;

      pdf = egr_sop ? egr_desc.pdf : in_pdf;
      len = egr_sop ? int'(egr_desc.len) : in_len;
      poison = egr_poison || (!egr_sop && in_poison);
      if (egr_valid) begin
        if (egr_sop) begin
          in_bytes.delete();
          if (egr_desc.head_valid)
            for (int j = 0; j < 4; j++) in_bytes.push_back(egr_desc.head[31-8*j-:8]);
        end
        for (int b = 0; b < BeatBytes; b++) in_bytes.push_back(beat_byte(egr_data, b));
        in_pdf <= pdf;
        in_len <= len;
        in_poison <= poison;

        if (egr_eop && bears_data(pdf, len, poison)) begin
          log_pdf.push_back(pdf);
          log_len.push_back(len);
          log_poison.push_back(poison);
          log_start.push_back(base + log_bytes.size());
          for (int j = 0; j < len && j < in_bytes.size(); j++) log_bytes.push_back(in_bytes[j]);
        end
      end
    end
  end

  // Merged stream, as the join proofs take it
  logic merge_open;
  beatcnt_t merge_left;
  logic merge_sop_q;
  logic merge_eop_q;
  beat_t merge_data_q;
  pkt_desc_t merge_desc_q;
  logic merge_poison_q;
  pkt_desc_t merge_desc_plain;
  logic merge_same;
  logic merge_frame_ok;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      merge_open <= 1'b0;
    end else if (m_valid && m_ready) begin
      merge_open <= !m_eop;
      merge_left <= m_sop ? len_beats(m_desc.len) - 1'b1 : merge_left - 1'b1;
    end
    merge_sop_q <= m_sop;
    merge_eop_q <= m_eop;
    merge_data_q <= m_data;
    merge_desc_q <= m_desc;
    merge_poison_q <= m_poison;
  end

  always_comb begin
    merge_desc_plain = '0;
    merge_desc_plain.pdf = m_desc.pdf;
    merge_desc_plain.len = m_desc.len;
    merge_same = m_sop == merge_sop_q && m_eop == merge_eop_q && m_data == merge_data_q
        && m_desc == merge_desc_q && m_poison == merge_poison_q;
    merge_frame_ok = m_sop == !merge_open && m_desc == merge_desc_plain;
    if (m_sop) begin
      merge_frame_ok &= m_desc.len != '0 && m_desc.len <= len_t'(256) &&
          m_eop == (len_beats(m_desc.len) == beatcnt_t'(1));
    end else begin
      merge_frame_ok &= m_eop == (merge_left == beatcnt_t'(1)) && m_desc == merge_desc_q
          && m_poison == merge_poison_q;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst); a_rx_frame_sop :
  assert property (out_valid && out_sop |-> !got_open)
  else $error("pcie rx: start beat inside an open packet");

  a_rx_frame_cont :
  assert property (out_valid && !out_sop |-> got_open)
  else $error("pcie rx: beat outside a packet");

  a_rx_dllp_whole :
  assert property (done_valid && done_kind |-> !done_nullify)
  else $error("pcie rx: DLLP presented with nullify");

  a_rx_len :
  assert property (done_valid && !done_nullify |-> done_count == done_len)
  else $error("pcie rx: %0d bytes presented for a length of %0d", done_count, done_len);

  a_merge_held :
  assert property (m_valid && !m_ready && !clear |=> clear || (m_valid && merge_same))
  else $error("pcie rx: merged beat changed while it waited");

  a_merge_whole :
  assert property (merge_open && !clear |-> m_valid)
  else $error("pcie rx: gap inside a merged packet");

  a_merge_frame :
  assert property (m_valid && !clear |-> merge_frame_ok)
  else $error("pcie rx: merged packet out of frame");

  a_rx_whole :
  assert property (judged |-> chain_found)
  else
    $error(
        "pcie rx: %0d-byte %s presented whole matches no chain of one tag",
        done_len,
        done_kind ? "DLLP" : "TLP"
    );

endmodule
