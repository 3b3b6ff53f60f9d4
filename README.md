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

## Features

- Transport header with HEC check and single-bit correction ahead of the
  path lookup, Length 00h as 256 bytes, padding removal and insertion.
- 128 HopIDs per adapter in path tables that traffic never sees torn, with
  path change events to every unit that keeps a copy.
- 32 KiB of cells per lane adapter with per-HopID queues, dedicated
  credits, a shared pool gated by ISE and ESE, cut-through for lane ingress
  and a background flush of removed paths.
- Crossbar with strict Priority then weighted round robin per egress,
  credit debit and refund per decision, and room reservation per packet.
- Credit grant records returned by HopID, resynchronization at link up and
  after Link Recovery, Link Recovery requests on uncorrectable headers.
- Control packets with CRC-32C, routing up, down and local, Read and Write
  Requests of 1 to 60 DWs, a duplicate filter for retries, notifications
  and Hot Plug Events with retransmission until acknowledged.
- Router, adapter, path and counters configuration spaces, the TMU
  capability with the HiFi values, a VSEC, the CM write restrictions and
  the router state machine with reset to defaults on upstream loss.
- USB3 Gen X tunneling with Start, Middle and End segmentation and
  reassembly of data packets up to 1,024 bytes.
- Host interface adapter (host build) with AXI4 descriptor rings, AXI4-Lite
  registers and one interrupt. Register headers are in `sw/`.
- Sleep in both builds, entered when every store and queue is idle, with
  Wake on Plug, Wake on USB3 and a wake pin.

The specification is `doc/interface.rst`. The design review is
`doc/design_review.rst`, the test plan `doc/test_plan.rst` and what is
missing or failing `doc/known_issues.rst`.

## Release 1.0

This is version 1.0 of the block, as it stands on this tree. Software reads
the version from DW 0Fh of the VSEC (00000100h: major 1, minor 0), in both
builds (`doc/interface.rst`, `sw/hu_cfg_regs.h`), and `top.version` and
`dev.version` check it.

| Build | Top module | Adapters |
|---|---|---|
| Host | `hu_host_router` | 0 control, 1 to 4 lane adapters of USB4 ports 0 and 1, 5 host interface, 6 and 7 downstream USB3 |
| Device | `hu_device_router` | 0 control, 1 and 2 lane adapters of upstream USB4 port 0, 3 to 6 of downstream ports 1 and 2, 7 upstream USB3 |

Both builds carry every feature listed above, Sleep with Wake on Plug,
Wake on USB3 and the wake pin included. The host interface adapter is in
the host build only, and in the host build a wake also raises the
interrupt with its own cause bit.

The open tools used are Verilator 5.052, slang 11.0.0, Yosys 0.69 with
SymbiYosys 0.68, and Rumur 2025.02.02. The versions of the simulator,
synthesis, the router and the equivalence checker that produced the
figures are printed by `make tool-versions` and listed in
`tools/README.rst`. Each figure of the results table below names the make
target that measured it, which is also how to reproduce it, and a figure
taken on an earlier tree says so. The release does not meet every target:
the rows of the 64-byte throughput, the clock, the layout and coverage say
what is missed, and `doc/known_issues.rst` lists every
missed target, failing test, unproved unit and known weakness with its
reason.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit; `host.f` and `device.f` list each build |
| `rtl/pkg/` | `hu_pkg` (standard layouts), `hu_own_pkg` (this router's own layouts), `hu_build_pkg` (adapter tables) |
| `rtl/if/` | One interface with modports per unit boundary |
| `rtl/chk/` | Checker modules with the concurrent assertions, bound to the units |
| `dv/unit/` | Unit testbenches with their own models |
| `dv/ref/`, `dv/top/`, `dv/dev/` | Reference model and the top-level testbenches of both builds |
| `dv/mutants/` | Mutant table, draw and run scripts, equivalence proofs |
| `dv/cov/` | Line, branch and cover point coverage flow, and the cover modules |
| `dv/gate/` | Reset check of the synthesized netlist |
| `formal/` | Proofs at reduced sizes |
| `model/` | Protocol models in Murphi |
| `doc/` | Specification, design review, test plan, known issues |
| `syn/` | Clock and port constraints |
| `pnr/` | Layout settings, hooks and report reader for the OpenROAD flow |
| `sw/` | Register headers for software |
| `tools/` | Everything specific to the simulator and synthesis tools |

## Running

The test command is `make ci`. It runs `make lint` (Verilator `-Wall` and
slang on both builds), `make test` (every unit and top-level test on fixed
seeds with assertions on, some from a random start state), `make elab`
(each build read as synthesis reads it, refusing latches, combinational
loops, undriven and multiply driven nets), `make mutants` and `make formal`.
On the development machine (8 cores, shared with a synthesis run at the
time) `.ci/run` took 33 minutes from a clean clone with an empty HOME.
`make model` runs the protocol models, with deadlock detection, outside
CI. The models take 4.4 minutes of processor time.

`make coverage` compiles each testbench once under Verilator, runs every
listed test on its build and reports line, branch and cover point coverage
(see `doc/test_plan.rst`). The device testbench now compiles in about 4
minutes of processor time (5 minutes on 4 jobs at a load average of 70),
where it took over 45 minutes before. No full run has finished on the
shared machine since, so coverage is not in `make ci` yet (see
`doc/known_issues.rst`). Outside CI, `make synth` synthesizes both builds,
`make timing` writes the host build's timing reports, `make pnr` lays out
each unit of both builds, `make equiv` proves each routed unit equal to
its RTL and `make gate` runs the synthesized host netlist in the simulator.
The layout flow is described in `pnr/README.rst`, and the tools behind each
target in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Where |
|---|---|---|---|
| Idle header latency, lane ingress to lane egress | 14 cycles | 14 cycles | `make test` (`top.latency`, `dev.latency`) |
| Throughput per USB4 port, 64 to 256-byte payloads, all ports loaded | 22.2 bytes/cycle (80 Gb/s) | 29.5 (host), 29.2 (device) | `make test` (`top.throughput`, `dev.throughput`) |
| Throughput per USB4 port, 64-byte payloads | 80 Gb/s of payload (22.2 bytes/cycle) | not met: 22.67 bytes/cycle of header and payload (host), 22.66 (device), the same before and after the one-credit-left signal; a 68-byte packet takes three 32-byte beats, so this is 21.33 bytes/cycle (76.8 Gb/s) of payload | `make test` (`top.throughput_64`, `dev.throughput_64`) |
| Header faults over all 32 bits, one- and two-bit | every one-bit fault delivered, every other dropped and counted | 100,000 injected, all as required | `make test` (`dev.hec_s1` to `dev.hec_s4`, `top.hec_100k`) |
| Upstream disconnect, paths gone and buffers free | 300 cycles | every path invalid, every store empty and every credit counter reset 5 cycles after the loss, loaded on every adapter | `make test` (`dev.loss_target`) |
| Weight 4 against Weight 1 | 4:1 | 4.00 | `make test` (`xbar.weights`) |
| Line and branch coverage of the RTL | 90% in every unit | not measured on this tree: no full run finished on the shared machine, so coverage is not in `make ci` (see `doc/known_issues.rst`) | `make coverage` |
| Mutants (deliberate test bugs) | each killed, proved equivalent, or at most two waived | 80 rows: 76 killed, 2 proved equivalent (M06, M29), 2 waived as equivalent (M21, M28) | `make mutants` |
| Clock, slow corner | 2222 ps | not met: static timing of the unplaced netlist -123.7 ps (host, at the lane egress credit deltas, then -95.9 ps at the host interface fetch queue), -109.5 ps (device, at the control buffer's grant queue, then -86.7 ps at the lane egress credit deltas) | `make synth` |
| Area and cells before placement | none given | host 999,471 cells (188,051 registers), 178,378 square micrometres; device 899,971 cells (170,825 registers), 167,004 square micrometres; with the macros | `make synth` |
| Layout, unit by unit | every net routed, no DRC, no negative slack at both corners, outputs within the boundary rule between units | not met, and not run on this tree as a whole. At earlier RTL (`30e8b1d`, and `798da71` for the lane ingresses, control buffers and path tables) every finished layout routed and met hold and register-to-register setup, but most units miss setup at outputs outside the boundary rule, the crossbar was not laid out, and the USB3 adapters and some path tables left router violations at their register file macros (see `pnr/README.rst`) | `make pnr` |
| Equivalence of each routed unit to its RTL | every routed unit proved | not met, and not run on this tree: of the layouts of earlier RTL, 13 routed units were proved equal and the lane egress, buffers and host interface gave no answer (see `pnr/README.rst`) | `make equiv` |
| Gate-level netlist | enumeration passes, every control output known after reset | not run on this tree; on the netlists of the earlier RTL `30e8b1d` host enumeration, the host reset check and device enumeration passed (see `pnr/README.rst`) | `make gate` |

Missed targets, failing tests and open weaknesses are listed in
`doc/known_issues.rst`.
