# Huahine-USB4

Huahine-USB4 is the transport and configuration layers of a USB4 version 2
router in SystemVerilog. Every adapter has a 256-bit ingress path into its
own packet buffer and a 256-bit egress path out of one shared crossbar, all
in one clock domain aimed at 450 MHz in ASAP7. One source gives two builds:
a host router (two USB4 ports, a host interface adapter, two downstream USB3
adapters, a downstream PCIe adapter) and a device router (one upstream and
two downstream USB4 ports, one upstream USB3 adapter, an upstream and a
downstream PCIe adapter).

```
 logical layer ──► hu_lane_rx ──► hu_buf ──┐                 ┌──► hu_lane_tx ──► logical layer
 USB3 link    ──► hu_usb3 ──────► hu_buf ──┤                 ├──► hu_usb3 ─────► USB3 link
 AXI4 rings   ──► hu_hia ───────► hu_buf ──┼──► hu_xbar ─────┼──► hu_hia ──────► AXI4 rings
 PCIe port    ──► hu_pcie ──────► hu_buf ──┤                 ├──► hu_pcie ─────► PCIe port
 responses    ──► hu_ctl ───────► hu_buf ──┘                 └──► hu_ctl ──► hu_cfg
              hu_path_tab (per adapter)     hu_link (per USB4 port), counters, TMU registers
```

## Features

- Lane streams packed at DW granularity in both directions, a packet
  starting in the DW after the previous one's last, with start and end DW
  indexes on every beat and the receive spacing rule enforced (an overrun
  is dropped, counted and its credit returned). Inside the router the first
  payload DW rides in the descriptor, so a 65-byte payload is two internal
  beats.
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
  Grants stay within the cells of the store however paths are rewritten,
  and the cells of a replaced allocation are released once the partner can
  no longer spend it.
- Control packets with CRC-32C, routing up, down and local, Read and Write
  Requests of 1 to 60 DWs, a duplicate filter for retries, notifications
  and Hot Plug Events with retransmission until acknowledged, and a share
  of the control store for each destination, so a stalled port blocks
  only its own packets.
- Router, adapter, path and counters configuration spaces, the TMU
  capability with the HiFi values, a VSEC, the CM write restrictions and
  the router state machine with reset to defaults on upstream loss.
- USB3 Gen X tunneling with Start, Middle and End segmentation and
  reassembly of data packets up to 1,024 bytes, each checked against the
  Data Length of its DPH.
- PCIe tunneling: the data link layer packets of an internal PCIe port cut
  through into 3h and 4h segments of a TLP tag, an EDB in place of a
  nullified TLP's last segment, ordered sets, electrical idle and PERST
  Active and Inactive, and a receive side that checks tag and index and
  never hands the port a TLP cut, joined or changed without nullify. The
  PCIe Adapter Configuration Capability holds PE, RST and the port's
  status (`sw/hu_pcie_regs.h`).
- Host interface adapter (host build) with AXI4 descriptor rings, AXI4-Lite
  registers and one interrupt. Register headers are in `sw/`.
- Sleep in both builds, entered when every store and queue is idle, with
  Wake on Plug, Wake on USB3 and a wake pin.

The specification is `doc/interface.rst`. The design review is
`doc/design_review.rst`, the test plan `doc/test_plan.rst` and what is
missing or failing `doc/known_issues.rst`.

## Release 2.0

This is version 2.0 of the block, as it stands on this tree. Software reads
the version from DW 0Fh of the VSEC (00000200h: major 2, minor 0), in both
builds (`doc/interface.rst`, `sw/hu_cfg_regs.h`), and `top.version` and
`dev.version` check it. Against 1.1 it adds PCIe tunneling: the PCIe
adapters and their `pe<n>_*` ports (`doc/interface.rst`, "PCIe ports" and
"PCIe tunneling", `sw/hu_pcie_regs.h`), Max Adapter 8 in the host build and
9 in the device build, seven crossbar ports in each, and four-bit adapter
numbers inside the router, which move IN_ADP of the host interface's
receive descriptor to bits 27:24. The USB3 reassembly now discards a data
packet whose length does not match the Data Length of its DPH. The release
does not meet every target of PCIe tunneling: the PCIe rate through a USB4
port, the clock in the unplaced netlists, and the layout and proofs of
every changed unit are listed as missed in `doc/known_issues.rst`.

| Build | Top module | Adapters |
|---|---|---|
| Host | `hu_host_router` | 0 control, 1 to 4 lane adapters of USB4 ports 0 and 1, 5 host interface, 6 and 7 downstream USB3, 8 downstream PCIe |
| Device | `hu_device_router` | 0 control, 1 and 2 lane adapters of upstream USB4 port 0, 3 to 6 of downstream ports 1 and 2, 7 upstream USB3, 8 upstream PCIe, 9 downstream PCIe |

Both builds carry every feature listed above, Sleep with Wake on Plug,
Wake on USB3 and the wake pin included. The host interface adapter is in
the host build only, and in the host build a wake also raises the
interrupt with its own cause bit.

The open tools used are Verilator 5.052, slang 11.0.0, Yosys 0.69 with
SymbiYosys 0.68, and Rumur 2025.02.02. The versions of the simulator,
synthesis, the router and the equivalence checker that produced the
figures are printed by `make tool-versions` and listed in
`tools/README.rst`. Each figure of the results table below names the make
target that measured it, which is also how to reproduce it. The release
does not meet every target: the rows of the clock, the layout, the
equivalence proofs, the gate-level run and coverage say what is missed,
and `doc/known_issues.rst` lists every missed target, failing test,
unproved unit and known weakness with its reason.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit; `host.f` and `device.f` list each build |
| `rtl/pkg/` | `hu_pkg` (standard layouts), `hu_own_pkg` (this router's own layouts), `hu_build_pkg` (adapter tables) |
| `rtl/if/` | One interface with modports per unit boundary |
| `rtl/chk/` | Checker modules with the concurrent assertions, bound to the units |
| `dv/unit/` | Unit testbenches with their own models |
| `dv/ref/`, `dv/top/`, `dv/dev/` | Reference models and the top-level testbenches of both builds |
| `dv/sys/` | Two-router testbench: the host build's USB4 port cabled to the device build's upstream port |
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
slang on both builds), `make test` (every unit, top-level and two-router
test on fixed seeds with assertions on, some from a random start state),
`make elab` (each build read as synthesis reads it, refusing latches,
combinational loops, undriven and multiply driven nets), `make mutants`
and `make formal` (16 proofs, run side by side, and 21 simulator runs with
the proof checkers bound). On this tree `make test` lists 570 tests. Two
are listed as known failures (`sys.pcie_rate` and `sys.pcie_rate_usb3_10g`;
see `doc/known_issues.rst`), which the run reports without failing.
A whole `.ci/run` on a clean clone of `c383998` (this tree but for
documents), with an empty `HOME` and five jobs on the 8-core development
machine shared with a Verilator run of every test, passed in 42.1 minutes:
lint, 569 tests passed and the two known failures failed as listed,
elaboration, 120 mutant rows (111 killed, 4 proved equivalent and 5 waived
as their rows say), 16 proofs and 21 simulator runs with the proof
checkers bound.
`make model` runs the protocol models, with deadlock detection, outside
CI. With two threads (`make model THREADS=2`) they take about ten
minutes.

`make coverage` compiles each testbench once under Verilator, runs the
tests of `dv/cov/selection` (every listed test today) and reports line,
branch and cover point coverage (see `doc/test_plan.rst`). A full run
takes about 50 minutes, which with `make ci` is over the time CI is
given, so coverage is not in `make ci` (see `doc/known_issues.rst`). Outside CI, `make synth` synthesizes both builds,
`make timing` lists the unit outputs of both builds that miss the boundary
rule between units, `make pnr` lays out each unit of both builds,
`make equiv` proves each routed unit equal to its RTL and `make gate` runs
both synthesized netlists in the simulator. Both builds are laid out at full
size unit by unit, every unit module once for all its places and the
crossbar by parts (its ingresses, its schedulers and its own logic).
The layout flow is described in `pnr/README.rst`, and the tools behind each
target in `tools/README.rst`.

## Measured results

Every figure below is of this tree unless it says otherwise. Throughput is
payload bytes leaving each USB4 port per cycle, headers and padding not
counted, with four paths per port and every port loaded on a permutation,
and cells of both parities in the packet stores.

| Figure | Target | Measured | Where |
|---|---|---|---|
| Idle header latency, lane ingress to lane egress, at every receive start DW | 14 cycles | 13 cycles at every start DW (both builds) | `make test` (`top.latency`, `dev.latency`) |
| Throughput per USB4 port, 64 to 256-byte mix, 20,000 cycles | 22.2 bytes/cycle (80 Gb/s) | 29.61 (host), 29.57 (device), worst port | `make test` (`top.throughput`, `dev.throughput`) |
| Throughput per USB4 port, worst payload size from 64 to 256 bytes | 22.2 bytes/cycle | 22.99 (host) and 23.00 (device) at 69 bytes, the most the receive spacing rule allows at that size | `make test` (`top.throughput_sizes_a` to `_f`, `dev.size_64_111` to `dev.size_208_256`) |
| Throughput per USB4 port, 64-byte payloads | 22.2 bytes/cycle | 25.61 (host) and 25.60 (device), since a two-beat packet takes 2.5 egress cycles on average with the ingress grant in its own cycle (see `doc/known_issues.rst`) | `make test` (`top.throughput_64`, `dev.throughput_64`) |
| Throughput per USB4 port, 68 and 69-byte permutations | 22.2 bytes/cycle | 27.20 and 22.98 (host), 27.20 and 23.00 (device) | `make test` (`top.throughput_68`, `top.throughput_69`, `dev.perm_68`, `dev.perm_69`) |
| Header faults over all 32 bits, one- and two-bit, on packed streams | every one-bit fault delivered, every other dropped and counted | 100,000 injected (10,616 more in a single Length bit), all as required; 25,000 in each device run | `make test` (`top.hec_100k`, `dev.hec_s1` to `dev.hec_s4`) |
| Upstream disconnect, paths gone and buffers free | 300 cycles | every path invalid, every store empty and every credit counter reset 13 cycles after the loss, loaded on every adapter | `make test` (`dev.loss_target`) |
| PCIe adapter throughput, each direction at once, 278-byte TLPs and a DLLP per four TLPs, 20,000 cycles | 17.8 bytes/cycle of data link layer bytes | 30.2 transmit and 27.3 receive for the adapter alone (every PCIe adapter of both builds) | `make test` (`pcie.pcie_throughput`, `_up`, `_dn9`) |
| The same through a USB4 port between two routers, beside a loaded USB3 tunnel | 17.8 bytes/cycle | not met on the paced cable: 16.84 and 16.87 beside USB3 at 10 Gb/s, the most the cable model carries, and 3.00 and 2.98 beside USB3 as fast as its port takes it. Met with no USB3 (19.45 both ways) and beside USB3 at 10 Gb/s on an unpaced cable (20.35 and 20.42) (see `doc/known_issues.rst`) | `make test` (`sys.pcie_rate_usb3_10g`, `sys.pcie_rate`, `sys.pcie_rate_no_usb3`, `sys.pcie_rate_usb3_10g_unpaced`) |
| Weight 4 against Weight 1 | 4:1 | 3.995 (1,602 to 401) | `make test` (`xbar.weights`) |
| Line and branch coverage of the RTL | 90% in every unit | met at `c383998` (this tree but for documents): every unit at 95.1% of lines or more (path table the lowest) and 95.6% of branches or more (lane egress), 98.8% and 98.1% in all, 461 of 461 cover points, from the 569 tests that passed under Verilator of the 571 listed; the two known failures failed. Not in `make ci` | `make coverage-all` |
| Mutants (deliberate test bugs) | each killed, proved equivalent, or at most two waived | not met: in the `make ci` run above, 120 rows, 111 killed, 4 proved equivalent (M06, M29, M102, M105) and 5 waived (M17, M28, M92, M95, M145), three over the limit; M17 and M92 survive since the mutant run stopped counting a random-start test's own failure as a kill, and M145 names the egress that the specification asks for where the crossbar does not (see `dv/mutants/README.rst`, `doc/known_issues.rst`) | `make mutants` |
| Clock, slow corner | 2222 ps | not met before placement: the static timing of `make synth`, on the unplaced netlists with the port load and driver, misses by 145.4 ps in the host build (a lane buffer's free list into a crossbar scheduler) and by 181.4 ps in the device build (the lane ingress's release state). Every unit's layout meets it (`make pnr`) | `make synth`, `make pnr` |
| Area and cells before placement | none given | host 1,464,268 cells and 242,332 um2, device 1,582,507 cells and 264,519 um2, with the macros, from `make synth` | `make synth` |
| Layout, unit by unit | every net routed, no DRC, no negative slack at both corners, with a load on every output and a driver on every input, outputs within the boundary rule between units | met: a plain `make synth` and then `make pnr` from a clean checkout of `dcb7803` (this tree's RTL but for comments) lay out all 27 unit modules of each build, the crossbar by parts, and all 54 layouts route clean and meet setup and hold at both corners, the least setup slack 24.1 ps WC (host control unit). The 48 (host) and 51 (device) cells of the top level between units are in no unit and are not laid out (see `pnr/README.rst`) | `make pnr` |
| Equivalence of each routed unit to its RTL | every routed unit proved | not met: `make equiv` was not run on this tree's layouts. Earlier layouts of the same unit RTL are proved for every crossbar ingress and scheduler, both lane egresses, the five lane ingresses, the link units, counter merges, path tables and the device configuration unit. The lane and protocol buffers, control units, host interface and PCIe and USB3 adapters gave no answer in 20 to 30 minutes. The control buffers and the host configuration unit have no proof, and neither has the crossbar's own logic, which is laid out by parts (see `doc/known_issues.rst`) | `make equiv` |
| Gate-level netlist | enumeration passes, every control output known after reset | met on the netlists of `make synth` at `dcb7803` (this tree's RTL but for comments): the host and device enumerations (215 and 318 checks) and both reset checks pass | `make gate` |

Missed targets, failing tests and open weaknesses are listed in
`doc/known_issues.rst`.
