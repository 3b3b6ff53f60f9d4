# Huahine-USB4

Huahine-USB4 is the transport and configuration layers of a USB4 version 2
router in SystemVerilog. Every adapter has a 256-bit ingress path into its
own packet buffer and a 256-bit egress path out of one shared crossbar, all
in one clock domain aimed at 450 MHz in ASAP7. One source gives two builds:
a host router (two USB4 ports, a host interface adapter, two downstream USB3
adapters) and a device router (one upstream and two downstream USB4 ports,
one upstream USB3 adapter).

```
 logical layer ──► hu_lane_rx ──► hu_buf ──┐                 ┌──► hu_lane_tx ──► logical layer
 USB3 link    ──► hu_usb3 ──────► hu_buf ──┤                 ├──► hu_usb3 ─────► USB3 link
 AXI4 rings   ──► hu_hia ───────► hu_buf ──┼──► hu_xbar ─────┼──► hu_hia ──────► AXI4 rings
 responses    ──► hu_ctl ───────► hu_buf ──┘                 └──► hu_ctl ──► hu_cfg
              hu_path_tab (per adapter)     hu_link (per USB4 port), counters, TMU registers
```

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit; `host.f` and `device.f` list each build, `chk.f` the bound checkers |
| `rtl/pkg/` | `hu_pkg` (standard layouts), `hu_own_pkg` (this router's own layouts), `hu_build_pkg` (adapter tables) |
| `rtl/if/` | One interface with modports per unit boundary |
| `dv/` | Unit testbenches (`dv/unit/`), top-level testbench and reference model (`dv/top/`, `dv/ref/`), test inputs (`dv/tests/`) |
| `doc/` | Specification (`interface.rst`), design review, test plan, known issues |
| `model/` | Protocol models in Murphi |
| `syn/` | Constraints |
| `sw/` | Register header for software |
| `tools/` | Everything specific to the simulator, synthesis and layout tools |

## Running

The test command is `make ci`, which runs `make lint` (Verilator `-Wall`
and slang on both builds), `make test` (every unit and top-level test on
fixed seeds, with assertions on) and `make elab` (each build read as
synthesis reads it, refusing latches, combinational loops, undriven and
multiply driven nets). `make model` runs the protocol models and `make
synth` synthesizes both builds; neither is part of CI. The tools behind
each target are described in `tools/README.rst`.

## Status

See `doc/known_issues.rst` for what is missing or failing.
