// Events queued for the control unit's notification engine
interface hu_notify_if;
  import hu_pkg::*;
  import hu_own_pkg::*;

  logic        valid;
  logic        ready;
  logic        hotplug;
  logic        unplug;
  adp_field_t  adapter;
  event_code_e code;

  modport src(
      output valid,
      input ready,
      output hotplug,
      output unplug,
      output adapter,
      output code
  );
  modport dst(input valid, output ready, input hotplug, input unplug, input adapter, input code);
endinterface
