// Internal PCIe port: data link layer packets, ordered sets and sideband
interface hu_pcie_if;
  import hu_pkg::*;

  // Port to router
  logic          in_valid;
  logic          in_ready;
  logic          in_sop;
  logic          in_eop;
  logic          in_kind;
  logic  [ 12:0] in_len;
  beat_t         in_data;
  logic  [  4:0] in_last;
  logic          in_nullify;

  // Router to port, taken at line rate
  logic          out_valid;
  logic          out_sop;
  logic          out_eop;
  logic          out_kind;
  logic  [ 12:0] out_len;
  beat_t         out_data;
  logic  [  4:0] out_last;
  logic          out_nullify;

  // Ordered sets
  logic          os_in_valid;
  logic          os_in_ready;
  logic  [127:0] os_in_data;
  logic          os_out_valid;
  logic  [127:0] os_out_data;

  // Sideband
  logic          ei_in;
  logic          ei_out;
  logic  [  4:0] ltssm;
  logic          link_up;
  logic          tunnel_up;
  logic          perst_n_in;
  logic          perst_n_out;

  modport adapter(
      input in_valid,
      output in_ready,
      input in_sop,
      input in_eop,
      input in_kind,
      input in_len,
      input in_data,
      input in_last,
      input in_nullify,
      output out_valid,
      output out_sop,
      output out_eop,
      output out_kind,
      output out_len,
      output out_data,
      output out_last,
      output out_nullify,
      input os_in_valid,
      output os_in_ready,
      input os_in_data,
      output os_out_valid,
      output os_out_data,
      input ei_in,
      output ei_out,
      input ltssm,
      input link_up,
      output tunnel_up,
      input perst_n_in,
      output perst_n_out
  );
  modport port(
      output in_valid,
      input in_ready,
      output in_sop,
      output in_eop,
      output in_kind,
      output in_len,
      output in_data,
      output in_last,
      output in_nullify,
      input out_valid,
      input out_sop,
      input out_eop,
      input out_kind,
      input out_len,
      input out_data,
      input out_last,
      input out_nullify,
      output os_in_valid,
      input os_in_ready,
      output os_in_data,
      input os_out_valid,
      input os_out_data,
      output ei_in,
      input ei_out,
      output ltssm,
      output link_up,
      input tunnel_up,
      output perst_n_in,
      input perst_n_out
  );
endinterface
