# Summerland-RTR

Summerland-RTR is a wormhole router for 3D and 4D meshes of up to 16 nodes per dimension. It sits between a package's neighbor links and its network interface, carries 128-bit flits in two message classes of two virtual channels each, and routes adaptively with the two-virtual-channel planar-adaptive scheme and the planar-network (PN) fault model of the planar adaptive fault-tolerant routing paper. One RTL gives a 3D build (7 ports) and a 4D build (9 ports) from the configuration struct `sr_pkg::sr_cfg_t`.

```
                 sideband words (labels, usable and alive masks)
                              |
  flit_i/credit_o  +--------------------+   +-----------+   +---------------+  flit_o/credit_i
  ---------------->| input port x N     |-->|           |-->| output port   |---------------->
                   | 32-flit shared buf |   | crossbar  |   | x N, credits  |
  inject (2 class) | local input + RC   |   |           |   | local output  | eject (2 class)
  ---------------->| next-hop RC x 2    |-->|           |-->| eject queues  |---------------->
                   +--------------------+   +-----------+   +---------------+
                        |        ^               ^
                        v        |               |
                   +--------------------------------+      +-----------+
                   | VC allocator | switch allocator |      | APB regs  |<--> APB, irq
                   +--------------------------------+      +-----------+
```

The specification is `doc/interface.rst`. The design review and its coverage are in `doc/design_review.rst`, and the verification notes in `doc/verification.rst`.

## Features

- Four-stage pipeline: pin register, buffer write and head decode, VC and speculative switch allocation with the next-hop route computed for both candidates, buffer read and crossbar into the output register.
- Lookahead routing over the planes xy and zy (3D) or xy, yz and zw (4D), split into increasing and decreasing networks with the paper's VC assignment, plus the deroute, two escapes and a destination check that reaches a destination behind one dead link.
- 32-flit shared input buffer per port (exactly 4,096 data bits in flops) with two reserved slots per VC, per-VC linked lists and credit-init per VC and for the pool.
- Separable VC allocator restricted to the packet's class, separable input-first switch allocator with speculation, age as a priority mask in front of one round-robin arbiter.
- Local port with one valid/ready channel per class in each direction and per-class eject queues.
- APB register block with identity, straps, link state and per-port flit counters.

## Not yet built

- The label engine and the reconfiguration controller. Until they exist, each router advertises every live neighbor as safe, from its link state alone, and stays in epoch 0. `epoch_change_o` is held low.
- Link-down handling in the ports: worm cuts, poisoned tails, re-route of unsent heads and fault records.
- The interrupt sources, fault map override, node removal and fault record registers. `irq_o` is held low.

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads each build and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | builds the Verilator testbenches and runs every test in `dv/tests/*.list` |
| `make synth` | OpenROAD flow synthesis of the 3D build on ASAP7 and a timing report at 1.875 ns |
| `make model` | rumur models of the label and epoch protocol (outside CI) |
| `make mutants` | runs the mutant table against its tests |

Test command: `make lint elab test mutants`

Tools: Verilator 5.052, slang, Yosys with `read_slang`, Python 3, and for `make synth` the OpenROAD flow scripts in `$FLOW_HOME`.

## Measured results

| target | requirement | measured | make target |
|---|---|---|---|

## Known issues
