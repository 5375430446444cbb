# Summerland-RTR

Summerland-RTR is a wormhole router for 3D and 4D meshes of up to 16 nodes per dimension. It sits between a package's neighbor links and its network interface, carries 128-bit flits in two message classes of two virtual channels each, and routes adaptively with the two-virtual-channel planar-adaptive scheme and the planar-network (PN) fault model of the planar adaptive fault-tolerant routing paper. One RTL gives a 3D build (7 ports) and a 4D build (9 ports) from the configuration struct `sr_pkg::sr_cfg_t`.

```
     sideband_i/o (epoch, labels, usable, alive, settled)       APB, irq
            |                                                      |
   +-----------------+   epoch state, port up   +---------------+  +-----------+
   | label engine    |------------------------->| reconfig ctrl |--| APB regs  |
   | PN labels, banks|<------ start, run -------| epochs, drain |  | records,  |
   +-----------------+                          | record queue  |  | counters  |
            | neighbor and own words            +---------------+  +-----------+
            v                                        ^ drain, records
  flit_i/credit_o  +--------------------+   +-----------+   +---------------+  flit_o/credit_i
  ---------------->| input port x N     |-->|           |-->| output port   |---------------->
                   | 32-flit shared buf |   | crossbar  |   | x N, credits, |
  inject (2 class) | local input, RC,   |   |           |   | pool share,   | eject (2 class)
  ---------------->| next-hop RC x 2,   |-->|           |-->| sent history  |---------------->
                   | re-route RC        |   +-----------+   | eject queues  |
                   +--------------------+         ^         +---------------+
                        |        ^                |
                        v        |                |
                   +----------------------------------+
                   | VC allocator | switch allocator  |
                   +----------------------------------+
```

The specification is `doc/interface.rst`. The design reviews and what covers each finding are in `doc/design_review.rst`, and the verification notes in `doc/verification.rst`. Software sees the block through `rtl/sr_regs.h`.

## Features

- Four-stage pipeline: pin register, buffer write and head decode, VC and speculative switch allocation with the next-hop route computed for both candidates, buffer read and crossbar into the output register.
- Lookahead routing over the planes xy and zy (3D) or xy, yz and zw (4D), split into increasing and decreasing networks with the paper's VC assignment, plus the deroute, two escapes, a destination check that reaches a destination behind one dead link, and edge rules (top row detour, far face run and far top corner) under which no pair fails and no packet under way is lost with one dead link or faulty node on meshes with at least three rows along the last plane's hd dimension.
- PN labels per subnetwork, iterated with the neighbors over the sideband, stability counted in rounds to the mesh diameter, and online reconfiguration through epochs: labeling, draining of old-epoch heads, and the run of the new epoch. Two parts of a mesh that join agree on one epoch, except in the cases under Known issues, and a router that cannot follow a far neighbor says so in its word (`behind`), so its neighbors stop waiting for it. A router routes into a neighbor with that neighbor's last stable labels of any epoch, a forwarded head carries the epoch of those labels, and the receiver honors a head only when that epoch is its active or target epoch and re-routes it otherwise. No output VC is allocated toward a neighbor that is dead in the router's own labels.
- Link-down handling: worms cut at the sender, poisoned tails at the receiver, unsent heads re-routed from their own slots, heads re-routed when every candidate port is down, and a fault record for each packet that occupied the failed link.
- Node removal, fault map override, and an epoch-change indication that holds ordered injection while routers change epoch.
- 32-flit shared input buffer per port (exactly 4,096 data bits in flops) with two reserved slots per VC, credit-init per VC and for the pool, and a sender-side limit on each VC's share of the pool.
- Separable VC allocator restricted to the packet's class, separable input-first switch allocator with speculation, in which age levels come ahead of round-robin order.
- Local port with one valid/ready channel per class in each direction and per-class eject queues.
- APB registers: identity, straps, epoch and labels, link state, fault map override, node removal, fault record queue with pop and overflow count, per-port flit and error counters, interrupt status and enable.

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads each build and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | builds the Verilator testbenches and runs every test in `dv/tests/*.list`, with `COVERAGE=1` built with line and user coverage |
| `make formal` | SymbiYosys proofs of the allocators, the output port's credits and the reconfiguration controller's drain |
| `make coverage` | line and branch coverage of every file in `rtl/` against 90% and the test plan's cover points, from the data of the last `make test COVERAGE=1`, outside CI |
| `make synth` | OpenROAD flow synthesis of the 3D and 4D builds on ASAP7 and a timing report of each at 1.875 ns |
| `make gate` | gate-level checks of the 3D netlist of the last `make synth`: reset from X in Icarus with every control output checked known, and `mesh_latency_3d` with the netlist at the measured interior router, outside CI |
| `make pnr` | OpenROAD flow layout on ASAP7 at 1.875 ns, one unit at a time (`UNITS=` to choose), outside CI |
| `make pnr-report` | cells, area, setup and hold slack at the WC and BC corners, router DRC count and unrouted nets per unit, failing on a missing report |
| `make model` | rumur models of the label and epoch protocol, outside CI (installs the Debian package `rumur` when missing) |
| `make mutants` | runs the mutant table against its tests |

A test that misses a target of the requirements stays in its list with a mark that names the one check it misses (`xfail=throughput`). `make test` counts it as a known issue, neither passed nor failed, only when that check's failure is the one failure it reported and the run ended at the testbench's own stop. A time-out, a crash, the cycle watchdog, an assertion or any other failed check fails it, and the figures of a failed test are not collected. The marks in use are listed in the verification notes.

Test command: `make lint elab test formal mutants`

`.ci/run` starts lint with elaboration, the formal proofs, the mutant rows and the tests side by side. It was run once on a clean clone of this version, before the last edits of this README and the verification notes, with an empty HOME on 8 cores with no layout running, and took 2,054 s. Lint, elaboration and the six proofs passed, the tests ended with 230 passed, 0 failed and 9 known issues, each failing only its named check, and all 35 mutant rows that are not waived were killed. The run ended with `271 passed, 0 failed`. The time on two cores was not measured, and `dv/tests/durations.txt` lacks the tests added in the last two versions, so the runner starts those in list order.

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with yices, eqy, Python 3, and for `make synth` the OpenROAD flow scripts in `$FLOW_HOME`.

## Measured results

| target | requirement | measured | make target |
|---|---|---|---|
| head latency port to port, idle mesh | 4 cycles | 4 cycles from every input of an interior router, local included, 3D and 4D | `make test` (`mesh_latency_3d`, `mesh_latency_4d`) |
| 17-flit packet after its head | 1 flit per cycle | 1 flit per cycle | `make test` (`mesh_streaming`) |
| accepted throughput, 4x4x4, uniform random, 9-flit packets, both classes, no faults | at least 0.60 of the bisection bound | peak 0.332 (seed 21) and 0.339 (seed 22) of the bound, both at an offered load of 0.40 | `make test` (`uniform_3d_seed21`, `uniform_3d_seed22`) |
| the same with three faulty nodes | at least 0.45 | peak 0.296 per live node, at an offered load of 0.30 | `make test` (`three_faulty_nodes_3d`) |
| every router runs the new epoch after a link goes down, 50% load | within 3,000 cycles | 567, 627 and 799 cycles for interior, edge and corner links in 3D, 535, 780 and 509 in 4D, 206 to 528 cycles in the other fault tests, 239 to 378 cycles after one router's reset | `make test` (`link_down_3d_*`, `link_down_4d_*`, fault tests, `router_reset_alone_*`) |
| packets lost when a link goes down | only those that occupied the link, each reported | 0 or 1 lost and 0 to 4 poisoned per link-down test, each reported by a record | `make test` (`link_down_3d_*`, `link_down_4d_*`) |
| one VC streaming alone | stated limit 18 flits per 27 cycles (0.667) | 0.665 flits per cycle | `make test` (`mesh_single_vc_stream`) |
| 4D, 3x3x3x3, uniform random, both classes | no target | peak 0.410 and 0.423 flits per node per cycle | `make test` (`uniform_4d_seed31`, `uniform_4d_seed32`) |
| clock on ASAP7, 3D build | 1.875 ns | synthesis only: worst setup slack +169.7 ps at the slow corner (`node_i` to `apb_rsp_o` in the register block), +369.6 ps register to register (local input to a switch allocator last-grant register), hold +1.1 ps at the fast corner, 379,166 cells | `make synth` |
| clock on ASAP7, 4D build | 1.875 ns | synthesis only, before the switch allocator change of this version: worst setup slack -123.3 ps at the slow corner (switch allocator crossbar select register to an output arbiter's last-grant register), hold +1.1 ps at the fast corner, 386,813 cells. Not yet synthesized with the change | `make synth` |

The label and epoch protocol is model-checked in rumur: the message model on a 2x2x3 mesh in lock-step cycles with one fault and the same link back up, two parts that join 8 and 9 epochs apart, a link that fails while the target is seven ahead, a router seven ahead whose drain is held until a link has fallen and risen (with the rest of the mesh five or six epochs after its target), a join eight epochs apart with the losing end's drain held, a join over two links whose losing seam router is held seven ahead until a head crosses the seam, a removal at a flagged router held seven ahead, a router that drains with two flagged neighbors and re-routes a head toward them, and a removed node that leaves its neighbor out as far. It keeps a lookahead word of any epoch on every port, counts a flagged neighbor as safe in its own labels, with the usable masks toward it taken from its lookahead word, and takes a neighbor's removal from its last word. It moves heads with the epoch of their lookahead word and checks that every head arrives with an epoch its receiver can order, that no head enters a removed node after completion, that no neighbor's word of the route epoch shows a removed node alive after completion, and that no head for a reachable node is sunk (76,934 states, no error, 91 s, over start modes 0 to 13). Its flagged relabel run (mode 14), in which the lookahead word of a flagged neighbor changes with the phase of the router, passes (2,795 states, no error, 1 s). The pipeline model of one corner router is unchanged (221,305 states, no error, 149 s). Both are run by `make model`, outside CI. What each leaves out is in the specification under "Protocol model".

`make formal` proves one-hot allocation (unbounded, 3D and 4D, with requests that leave by their arrival port on the last plane's hd+, ld+ and ld- ports), that the output port never overruns its receiver (unbounded, k-induction at depth 3, on the 32-slot buffer), that a drained router runs the new epoch in the next cycle and completes a removal only when every term of Node removal holds (unbounded), and that an input VC holding a waiting head has it allocated or re-routed within the drain bound `B = R + G` of the specification (unbounded, for allocator grant times G of 16 and 64 cycles). The six proofs took 615 CPU seconds on a loaded machine. The proofs, their sizes and run times are in `doc/verification.rst`.

`make mutants` runs the 36 rows of `dv/mutants/mutants.tsv`, deliberate test bugs of one line each, applied to copies of the RTL. One row is waived. The other 35 were run on this version in the `.ci/run` above, and every one was killed (see `doc/verification.rst`).

The synthesis figures come from the synthesized netlist with an ideal clock and no wire load, so they are not sign-off timing. The 3D figures were measured on the version before the re-route of returned heads, the one cut record per packet, the `behind` flag, the epoch rule changes and the timing changes of this version, and the 4D figures on a version before that. Neither build was synthesized again with those changes.

The 3D router synthesizes to about 379,100 cells, far more than the roughly 40,000 that place and route here, so `make pnr` runs the stock OpenROAD flow on ASAP7 one unit at a time: input port, local input, output port, local output, VC allocator, switch allocator, crossbar, route computation, label engine, reconfiguration controller and register block. Each unit is built in the 3D configuration through a wrapper in `syn/` that adds no logic. One configuration file and one SDC serve every unit. Each signal between two units has one arrival time and one earliest arrival, 20 ps after the clock. The receiving unit takes them as its input delays and the sending unit must meet both at its output, so the setup budgets of the two units on a path add up to the 1.875 ns period and their hold checks meet at the same 20 ps. Router pins keep their own external minimums of 20 ps at inputs and 0 at outputs. The flow repairs hold to 25 ps, and to 40 ps in the reconfiguration controller, because the BC hold slack of the unit outputs came out up to 18 ps lower after detailed routing than the global route estimate that the repair works from, and 25 ps lower on the controller's status outputs. The reset is timed from the clock tree step on.

The table gives the units laid out by `make pnr`, one to three units at a time on 8 cores shared with other builds, each read by `make pnr-report`. Slack is in ps. The hold columns include the reset removal checks. The label engine, the input port and the local input were laid out on this version, the reconfiguration controller and the output port after their second timing change, which this version keeps. The detailed routing of the input port, the reconfiguration controller and the output port was stopped once (killed when memory ran out, or stopped to free memory for another layout) and resumed from its global route, so their times are the sum of both parts. The VC allocator row is of the version before the second timing change, which did not lay out (see Known issues).

| unit | cells | area (um2) | setup WC | setup BC | hold WC | hold BC | DRC violations | unrouted nets | run time (min) |
|---|---|---|---|---|---|---|---|---|---|
| register block | 4,751 | 624.5 | +32.2 | +227.1 | +36.3 | +15.4 | 0 | 0 | 14.4 |
| crossbar | 9,543 | 888.2 | +173.6 | +330.5 | +67.2 | +33.8 | 0 | 0 | 24.6 |
| route computation | 568 | 50.8 | +218.0 | +610.2 | +72.2 | +33.0 | 0 | 0 | 4.7 |
| VC allocator | 17,630 | 1,744.8 | -423.3 | +156.5 | +38.6 | +8.8 | 0 | 0 | 45.6 |
| switch allocator | 6,753 | 667.6 | +23.7 | +216.8 | +51.1 | +9.4 | 0 | 0 | 28.0 |
| local output | 5,018 | 748.4 | +6.0 | +52.3 | +41.1 | +9.6 | 0 | 0 | 15.3 |
| output port | 8,519 | 1,223.7 | -4.0 | +46.9 | +48.9 | +6.0 | 0 | 0 | 34.9 |
| reconfiguration controller | 10,537 | 1,576.9 | +6.6 | +207.2 | +70.5 | +16.2 | 0 | 0 | 52.4 |
| input port | 46,826 | 6,053.1 | -295.4 | -36.6 | +79.9 | +35.1 | 0 | 0 | 145.2 |
| label engine | 22,328 | 2,651.8 | -270.6 | -51.6 | +60.1 | +21.4 | 0 | 0 | 33.1 |
| local input | 45,759 | 5,970.8 | -284.0 | -30.8 | +78.9 | +34.7 | 0 | 0 | 158.1 |

## Known issues

- The 3D throughput target is missed: the peak accepted throughput is 0.332 and 0.339 of the bisection bound against 0.60 (`uniform_3d_seed21`, `uniform_3d_seed22`, marked `throughput`). It was 0.462 before the single-fault route rules and 0.367 before the far face rules, so the edge rules that keep packets from failing under a single fault cost about a quarter of the fault-free peak. Each worm is held to the credit loop's rate (0.28 to 0.67 flits per cycle by the number of VCs streaming on a link), so heads queue behind worms that hold their output VCs, and the eject channel of a class runs at one open packet's arrival rate ("Limiting resource" in `doc/verification.rst`). Two trials of packet admission, with occupancy caps on the pool and then with the caps and the share limit together, lowered the peak to 0.300 and 0.296 and failed `o1_response_drain`, so admission is not in this version ("Packet admission trial" in `doc/verification.rst`). The length field in the head, its check at the local input and the local input's own testbench came with admission and are not in this version either.
- With three faulty nodes the peak is 0.296 per live node against 0.45 (`three_faulty_nodes_3d`, marked `throughput`). Load gathers on the links of the six live central routers, and most heads there have one candidate ("Three faulty nodes" in `doc/verification.rst`).
- On a mesh with only two rows along the last plane's hd dimension (for example 4x2x4), a packet for the far top corner that stepped onto the far face in the lower row is lost when the link above it fails (4 packet states on 4x2x4, 9 on 3x3x2x3). The required meshes have three or more rows and lose none.
- Three or more parts of a mesh that join in a ring can wait on each other for good (design review K1), so no router of the ring runs again (`label_3d_join_ring`, marked `run_bound`). With the `behind` flag every seam router leaves both seam neighbors out of its rounds, but it does not run while it leaves the flagged one out, so the ring still hangs. Sideband bit 62 is now `behind`, so an earlier two-flag candidate rule no longer fits the word.
- A router that drains while it leaves a flagged neighbor out counts that neighbor as safe in its own labels, and only its masks toward the neighbor follow the neighbor's last stable labels (design review H1). Where a fault beyond the flagged router makes the draining router unsafe, its labels are less unsafe than the fixpoint until the flagged router catches up, and a router further out can route a packet into it toward a hop it does not offer, where the packet is sunk. It needs a router held seven epochs ahead and several faults. No test builds the case.
- A head's `epoch` is one of its receiver's own epochs, and the receiver compares it for equality with its active and target epochs. A head whose receiver has run sixteen or more epochs since that word can match one of them by wrapping and be honored with an old route (Heads and epochs). Nothing bounds the time a head can wait unsent at its sender.
- A router seven epochs ahead of its active epoch can see a neighbor's word as far without any join and then run its target epoch with that far neighbor counted as safe, so for that epoch its labels can differ from the fixpoint and packets can be routed into a dead end and sunk (design review Q2). No test or model run reaches the case.
- A router does not run its target epoch while a head that holds an output VC waits unsent for credits, although Heads and epochs counts only heads not yet allocated as old-epoch heads. The input buffer sets the old bit of every held head when `target` changes, a head already allocated included, and clears it only at an allocation or a re-route. In `flagged_pair_reroute_3d` and `_4d` the x- neighbor of the router stays in draining for as long as the packet waits there with its credits withheld, so the test does not require that neighbor to run. A drain can thus wait on the credits of a downstream router.
- `seven_ahead_far_3d` and `seven_ahead_far_4d` fail their own check that every step of their case was reached (marked `case_steps`). The case needs two heads routed from the held router's stable word while its x- neighbor still labels that epoch, and that neighbor enters draining in the cycle the word reaches it, so the bench does not build the step. The label bench's `far_eight_drain` tests check at the label engine that the port comes into use on the far neighbor's stable word.
- A node being removed that loses its last live link while a worm leaves on it can complete a cycle or two before a cut flit reaches the neighbor (design review N2). The packet is reported by its cut record.
- A packet queued behind another in the same VC leaves two cycles after that packet's tail, and three after a single-flit packet, so a VC streaming back-to-back packets loses a cycle per packet.
- One mutant row is waived with its reason in `dv/mutants/waivers.tsv`: M37 (a local input ready raised a cycle early), because no present test measures injection latency with a full skid.
- `ip3d_x_cut_queue_seed1`, `ip3d_y_cut_queue_seed2` and `ip4d_w_cut_queue_seed3` fail their own check that the cut-record guard held a worm back (marked `guard_reach`). With the records counted as Fault records states (the one on offer has left the queue), no round of the scenario has a worm to hold back while two records wait behind the one on offer (design review E12). Every cut record is offered with its fields and none is lost.
- The mesh monitor holds every label set that an epoch number can have (a held trigger's change, each way in which the neighbors of a group of flagged routers can count them), each computed by the reference model, and accepts a next-hop route that matches any of them. Its sets count a left-out flagged router with the labels of its lookahead word in its neighbors' labels as well as in their masks, where the specification counts it as safe in the labels, so in that state its check is not exactly the specification's. The flagged tests passed with it, and it has not been brought in line. In the link flap burst and join tests these sets pile up (up to 72 for one epoch in `link_flap_burst_3d` and 87 in `mesh_join_9`), so the check there is looser than in the other fault tests. Where more than 64 ways arise at once (8,192 in `mesh_join_9`, with 13 routers left out within 14 cycles of their links coming up), the monitor makes sets for the first 64 only, so it can refuse a route that the specification allows, though it never accepts one more. The time after which a trigger counts as held (8 cycles) was taken from runs, and the 14 cycles after which a port has the lookahead word of a flagged neighbor were chosen from the link latency, neither from the specification. The monitor is not told about `OVERRIDE` writes.
- The local input has no testbench of its own.
- Coverage is not part of CI. `make test COVERAGE=1` and `make coverage` collect line, branch and cover-point data over the whole suite, but the whole suite has never finished under coverage, so no whole-suite figure is stated. The coverage build of the mesh bench's router block alone takes more than 25 CPU minutes.
- The drain bound of the specification (Heads and epochs) is proved for one input VC (`fv_drain`), with the re-route time R = 12 and the allocator's grant time G assumed. Neither time is proved, and heads queued behind another packet of their VC are not covered. The proof counts from the cycle after the input VC sees the target's mask of alive neighbors, the second or third cycle of draining, while the specification counts from the first.
- Five units miss timing after `make pnr` (table above), and the other six pass. The label engine, the output port and the VC allocator miss after two timing changes each. The input port and the local input were laid out on the version before this one and again on this one, with no change aimed at their timing, and miss by about the same amounts both times. The second timing changes keep every port's value in every cycle. They were checked by the unit tests, the unit's proof where one exists, and a comparison with the old unit that is not committed: a Yosys equivalence proof for the output port, random co-simulation for the label engine and the VC allocator, and a proof with a four-entry record queue for the reconfiguration controller, which now passes. The output port misses by 4.0 ps at the WC corner, from `alloc_i` to `ovc_free_o`, a path of four cells in 0.05 of the period. The label engine misses by 270.6 ps at the WC corner, from `epoch_i` through the route epoch compare to `neighbor_word_o`, and by 51.6 ps at the BC corner, from `link_up_i` to `neighbor_word_o`. An input at 0.15 or a pin at 0.25 of the period leaves 94 to 281 ps to a label output due at 0.30, which no RTL change inside the unit can meet. The input port misses by 295.4 ps at the WC corner and 36.6 ps at the BC corner, and the local input by 284.0 and 30.8 ps, all from `epoch_i` to `sa_req_o`. Only the phase bits of `epoch_i` reach `sa_req_o`, through 13 levels of generic gates, and the signal arrives at 0.15 of the period for an output due at 0.25, so 187.5 ps remain. The input port also misses reset recovery by 81.6 ps at the WC corner, through the flow's buffer chain on `rst_ni` to the input buffer's control registers, which the local input now meets. A change of the input VC request (registered front-slot control bits and per-candidate port flags) was written and tested on the version before this one, estimated from gate delays, not measured, to leave about 190 to 210 ps at the WC corner, and not kept. The VC allocator misses by 423.3 ps, from `ovc_free_i` to `win_o` (0.40 of the period against about 1,170 ps of logic). A matrix form of its arbiters reached -27.9 ps at floorplan with 2.5 times the cells, and its layout failed in global routing with congestion at 40% utilization, so it is not in this version. Closing the input-to-output paths of the label engine, the input ports and the VC allocator needs a change of the port budgets or of the pipeline.
- The 4D build has not been synthesized since the switch allocator change of this version, so its miss of 123 ps before that change is not shown closed.
- `make gate` passes its reset check from X in Icarus on the 3D netlist of an earlier version, but its mesh test with the netlist at one router has never finished building: Verilator converts the netlist and the two RTL router blocks side by side at about 4.5 GB each, and both tries were stopped after more than 20 minutes.
