========================
Summerland-RTR interface
========================

Summerland-RTR is one router of a 3D or 4D mesh of up to 16 nodes per dimension. It moves 128-bit flits by wormhole switching between its network ports and the node's network interface (NI), and routes them adaptively with the two-virtual-channel planar-adaptive scheme and the planar-network (PN) fault model of the planar adaptive fault-tolerant routing paper (Sections 3 to 5). This document specifies what is seen at the ports and registers. It is the reference for the transaction-level model and the testbench.

Builds
======

One RTL serves both builds. The configuration struct ``sr_pkg::sr_cfg_t`` selects the build through ``NumDims``.

=====  ==========  ===================================================  ============================
build  dimensions  ports                                                planes (ld, hd)
=====  ==========  ===================================================  ============================
3D     x y z       local, x+, x-, y+, y-, z+, z- (7)                    P0 = (x, y), P1 = (z, y)
4D     x y z w     local, x+, x-, y+, y-, z+, z-, w+, w- (9)            P0 = (x, y), P1 = (y, z), P2 = (w, z)
=====  ==========  ===================================================  ============================

Port 0 is the local port. Port ``1 + 2d`` is the plus direction of dimension ``d`` and port ``2 + 2d`` the minus direction (x = 0, y = 1, z = 2, w = 3). At the top level the network ports are packed into arrays indexed by ``port - 1``.

======================  =========  ========  ==========================================
``sr_cfg_t`` field      3D build   4D build  meaning
======================  =========  ========  ==========================================
``NumDims``             3          4         dimensions
``BufDepth``            32         32        flit slots per input buffer
``ReservedPerVc``       2          2         slots reserved for each VC
``LinkLatency``         10         10        W, one-way latency pin to pin in cycles
``LinkSkew``            12         12        K, most cycles between the two ends seeing a link fall
``EjectDepth``          4          4         entries of each per-class eject queue
``RecordDepth``         32         32        fault record queue entries
``RefreshPeriod``       64         64        cycles between sideband refreshes
======================  =========  ========  ==========================================

Ports
=====

The top is ``sr_router``. Its parameters are ``Cfg`` (``sr_pkg::SrCfg3d`` or ``sr_pkg::SrCfg4d``) and the request and response types ``flit_t`` (``sr_flit_t``), ``credit_t`` (``sr_credit_t``), ``apb_req_t`` and ``apb_rsp_t``. ``N`` below is ``2 * NumDims``.

====================  =====  =========================  ==========================================================
port                  dir    type                       meaning
====================  =====  =========================  ==========================================================
``clk_i``             in     logic                      the only clock, 533 MHz target
``rst_ni``            in     logic                      reset, active low, asserted asynchronously and released synchronously to ``clk_i`` by a reset synchronizer outside the block
``node_i``            in     ``sr_coords_t``            own coordinates, strap, stable out of reset
``extent_i``          in     ``sr_coords_t``            highest coordinate per dimension (nodes minus one), strap
``link_up_i``         in     logic [N-1:0]              link controller reports the link up
``flit_i``            in     ``flit_t [N-1:0]``         flit from the neighbor
``flit_o``            out    ``flit_t [N-1:0]``         flit to the neighbor, registered
``credit_i``          in     ``credit_t [N-1:0]``       credits and credit-init from the neighbor
``credit_o``          out    ``credit_t [N-1:0]``       credits and credit-init to the neighbor, registered
``sideband_i``        in     ``sr_sideband_t [N-1:0]``  neighbor's label word
``sideband_o``        out    ``sr_sideband_t [N-1:0]``  own label word, registered
``inject_valid_i``    in     logic [1:0]                NI offers a flit, one channel per class
``inject_ready_o``    out    logic [1:0]                router takes it
``inject_flit_i``     in     ``sr_local_flit_t [1:0]``  injected flit
``eject_valid_o``     out    logic [1:0]                router offers a flit, one channel per class
``eject_ready_i``     in     logic [1:0]                NI takes it
``eject_flit_o``      out    ``sr_local_flit_t [1:0]``  ejected flit
``epoch_change_o``    out    logic                      epoch-change indication to the NI
``apb_req_i``         in     ``apb_req_t``              APB request
``apb_rsp_o``         out    ``apb_rsp_t``              APB response
``irq_o``             out    logic                      interrupt, level, active high
====================  =====  =========================  ==========================================================

Index 0 of the local channel arrays is the request class and index 1 the response class. Every output is driven from a register except ``inject_ready_o``, which is a function of registers only, and ``apb_rsp_o``.

Flits
=====

``sr_flit_t`` carries one flit per cycle on a link.

==========  =====  ===================================================================
field       bits   meaning
==========  =====  ===================================================================
``valid``   1      a flit is present
``vc``      2      ``{class, vc}``, class 0 request, 1 response
``head``    1      first flit of a packet
``tail``    1      last flit of a packet (a single-flit packet sets both)
``poison``  1      the packet was truncated, set on the tail only
``data``    128    header in the low bits of a head flit, payload otherwise
==========  =====  ===================================================================

``sr_local_flit_t`` has the same fields less ``valid`` and ``vc``.

Header
------

The header is ``sr_header_t`` in ``data[73:0]`` of every head flit. Bits 127 to 74 of a head and all bits of other flits are payload and cross the router unchanged.

================  ======  ====================================================================
field             bits    meaning
================  ======  ====================================================================
``dst``           15:0    destination x, y, z, w, 4 bits each from bit 0 (w is 0 in 3D)
``src``           31:16   source coordinates, same layout
``msg_class``     32      0 request, 1 response
``ordered``       33      the packet takes the deterministic path
``epoch``         37:34   epoch under which ``route`` was computed
``route``         53:38   route at the receiving router, ``sr_route_t`` below
``age``           57:54   cycles the head lost in allocation after its first request, summed over hops, saturating at 15
``tag``           73:58   NI packet tag, quoted by fault records
================  ======  ====================================================================

``sr_route_t``, from its low bit:

================  ====  ====================================================================
field             bits  meaning
================  ====  ====================================================================
``cand_port[0]``  4     first candidate output port
``cand_port[1]``  4     second candidate output port
``cand_valid``    2     bit i set when candidate i exists
``net``           1     network at the receiving router, 0 inc, 1 dec
``plane``         2     plane at the receiving router
``equal``         1     both candidates are equal choices, else candidate 0 is preferred
``sink``          1     the receiving router sinks the packet whole
``suspect``       1     the destination has been seen dead from one of its neighbors
================  ====  ====================================================================

At injection the NI fills ``dst``, ``ordered``, ``tag`` and the payload. The router overwrites ``src`` with ``node_i``, ``msg_class`` with the channel's class, ``age`` with 0, and ``epoch`` and ``route`` with its own values. At every hop the router rewrites ``route``, ``epoch`` and ``age`` of a head it forwards to a network port. A head ejected at the local port is delivered as it arrived, so its route is the one computed for the ejecting router, whose candidate 0 is port 0.

Network links and credits
=========================

Link contract
-------------

The link controller outside the block carries flits, credits and the sideband word between neighbors. It must meet these rules, and the testbench link partner models exactly them:

- Flits and credits are delivered in order, each within W = ``LinkLatency`` cycles from the sender's pins to the receiver's pins (W = 10).
- Nothing is delivered to a router while its own ``link_up_i`` is low, and nothing is accepted from a sender after the sender's ``link_up_i`` falls. A flit or credit on the wire when the link dies can be lost.
- Nothing sent before a link goes down is delivered after it comes back up.
- The two ends can see ``link_up_i`` rise at different cycles.
- The two ends see ``link_up_i`` fall within K = ``LinkSkew`` cycles of each other (K = 12), and neither end sees it rise again before both have seen it fall.
- While a router is in reset, ``link_up_i`` is low at both ends of each of its links, and it rises again only after the reset has ended.

A flit counts as sent only when it is on ``flit_o`` in a cycle where ``link_up_i`` of that port is high.

Credits
-------

Each input buffer holds 32 flits shared by the port's four VCs. Both ends apply the same accounting, so the sender never overruns the receiver:

- Each VC owns two reserved slots. The other 24 form a shared pool.
- For each VC the sender keeps ``out[v]``, the flits sent and not yet credited. The pool in use is the sum over VCs of ``max(0, out[v] - 2)``.
- A flit on VC ``v`` can be sent when ``out[v] < 2``, or when the pool has been initialized and ``max(0, out[v] - 2) < 2 * (24 - pool in use)``. A VC therefore takes a pool slot only while its own share of the pool is below twice the free pool, which also keeps the pool in use at most 24.
- The receiver returns one credit, ``credit.valid`` with ``credit.vc``, for each flit that leaves its buffer. At most one credit per port is returned per cycle.
- Flits left in a VC from before the link came up return no credit, because the sender cleared its counts. A VC returns credits again once it has been empty since the link came up, which is also when its credit-init bit is driven.

The share limit binds only the sender. The receiver places each flit in its VC's reserved slots or in the pool exactly as above, so it needs no knowledge of the limit.

The loop from a switch grant at the sender to the reuse of the same credit is 28 cycles with W = 10 for a head: two cycles to the sender's pins, W on the wire, four cycles through the receiver to the point where the flit is known to be sent onward, one cycle to the credit register, W on the wire, and one cycle in the sender's credit input register. A body flit that the receiver forwards at once spends three cycles in the receiver, so a stream runs on a 27-cycle loop. A VC alone on a link can hold 18 slots (16 of them in the pool). A 17-flit packet needs 17 slots before its first credit can return, so on an idle mesh it leaves at one flit per cycle. VCs streaming together without end on one link are limited as follows.

=====================  ============  ======================  =====================================
VCs streaming on link  slots per VC  slots on the link       flits per cycle, 27-cycle loop
=====================  ============  ======================  =====================================
1                      18            18                      0.667
2                      12            24                      0.889
3                      9             27                      1
4                      7 to 8        30                      1
=====================  ============  ======================  =====================================

We accept the lower rate of one or two VCs streaming alone, because without the limit a VC blocked downstream keeps the whole pool and leaves every other VC of the link its two reserved slots per loop.

With four VCs streaming the shares settle at 6, 6, 5 and 5 pool slots, because a fifth taker would need a share below twice the two free slots. The 30 slots still cover the 27-cycle loop.

The pool is shared by both classes. A blocked VC keeps the slots it holds, but it takes no new pool slot once its share reaches twice the free pool. One blocked VC therefore holds at most 16 pool slots, and two blocked VCs at most 22 (one takes 16 while alone, and the other can then take 6). When both VCs of one class are blocked, each VC of the other class keeps its two reserved slots, and the class can still take the last two pool slots. The other class thus moves at least six flits per credit loop on the link, and each of its VCs at least two, which is the guarantee the two classes give each other. Three blocked VCs can hold the whole pool. Because each class also ejects one packet at a time, one slow worm can set the delivery rate of its class at a node for as long as it lasts.

A slot is freed, and its credit returned, only after its flit has been sent onward (on the downstream pins with that link up, or taken into an eject queue). A head that is caught unsent can then be re-routed from its own slot. A body or tail flit caught unsent belongs to a packet that is cut, so its slot is freed and its credit returned in the cycle after, as if it had been sent.

Credit-init
-----------

After reset and after every rise of ``link_up_i``, the sender holds no credits for the port. ``credit.init`` has one bit per VC and one for the pool. Bit ``v`` means that VC ``v``'s two reserved slots are free and its count is zero. The top bit means that the whole pool is free.

- The receiver drives bit ``v`` while ``link_up_i`` is high, VC ``v`` holds no flit and no pending poisoned tail, and no flit has arrived on VC ``v`` since the link came up.
- The receiver drives the pool bit while ``link_up_i`` is high, no VC holds more than two flits, and no flit has been placed in the pool since the link came up.
- The sender takes a bit only while it waits for it. A VC whose bit has not been taken cannot send. Until the pool bit is taken, a VC can use only its reserved slots.

Initializing each VC separately means that a VC whose old flits cannot leave does not hold back the reserved slots of the other class. The pool is different: while any VC still holds more than two old flits after the link comes up, the pool bit is withheld, and every VC, of either class, has only its reserved slots (two flits per VC per credit loop). The guarantee between the classes under Credits holds from the cycle the pool bit is taken. The bits are repeated every cycle until the first flit arrives, because the far end's ``link_up_i`` may rise later than the near end's.

Local port
==========

The NI side has one valid and ready channel per class in each direction. A blocked class never holds up the other. The two classes share one buffer write per cycle, so when both inject in the same cycle one of the two flits enters the pipeline a cycle later.

- Injection: a flit is taken in a cycle where ``inject_valid_i`` and ``inject_ready_o`` are both high. ``inject_ready_o`` does not depend on ``inject_valid_i``. A packet's flits must arrive on one channel in order, head first, and a channel carries one packet at a time from head to tail.
- Ejection: a flit is delivered in a cycle where ``eject_valid_o`` and ``eject_ready_i`` are both high. Each class carries one packet at a time from head to tail, so flits of two packets of one class never interleave.
- ``eject_flit_o`` holds its value while ``eject_valid_o`` is high and ``eject_ready_i`` is low.

An injected packet can be longer than the buffer, and ``inject_ready_o`` paces its flits. The local input has no pin register: the local route is computed in the cycle the flit is taken.

Ordering
--------

Within an epoch an ordered packet takes one deterministic path and one VC on every hop, so the ordered packets of one source, destination and class arrive in injection order. Across an epoch change a packet in flight on the old path can be overtaken by a later one on the new path. While ``epoch_change_o`` is high the router holds ordered injections, and an NI that needs order across the change waits for its earlier ordered packets of that flow to be acknowledged end to end before injecting the next. Unordered packets can arrive in any order.

The indication cannot cover ordered packets that were already in flight when it rose: a packet held up on the old path can be overtaken by a later packet that a new route sends around the failure. An NI that needs order across epochs must therefore also number the ordered packets of each flow in their payload and restore the order at the destination, with a bounded window of packets not yet acknowledged. The router does not look at the number.

Routing
=======

Both classes use identical, disjoint copies of one routing function. A route is computed one hop ahead: the router that forwards a head computes the route the next router will use, from the next router's coordinates and the word that router advertises on the sideband, and writes it into the header. The local input computes the route at its own router for an injected packet.

Planes, networks and VCs
------------------------

Every plane has a low dimension (ld) and a high dimension (hd). In each plane a packet is in the increasing (inc) or decreasing (dec) network. The inc network only moves along hd in the plus direction and the dec network only in the minus direction, while ld hops go either way. The tables give the VC within the packet's class for every hop. VC0 is the paper's c(d,1) and VC1 is c(d,2).

3D build:

=============  =============  ============
plane, net     ld hops        hd hops
=============  =============  ============
P0 xy, inc     x+ x- on VC0   y+ on VC0
P0 xy, dec     x+ x- on VC1   y- on VC0
P1 zy, inc     z+ z- on VC0   y+ on VC1
P1 zy, dec     z+ z- on VC1   y- on VC1
=============  =============  ============

4D build:

=============  =============================  ============
plane, net     ld hops                        hd hops
=============  =============================  ============
P0 xy, inc     x+ x- on VC0                   y+ on VC0
P0 xy, dec     x+ x- on VC1                   y- on VC0
P1 yz, inc     y+ y- on VC0 (shared with P0)  z+ on VC0
P1 yz, dec     y+ y- on VC1                   z- on VC0
P2 zw, inc     w+ w- on VC0                   z+ on VC1
P2 zw, dec     w+ w- on VC1                   z- on VC1
=============  =============================  ============

The last plane is P1 in 3D and P2 in 4D. The subnetwork of a packet is its plane and network, numbered ``2 * plane + net`` (xy+ = 0, xy- = 1, then zy+ and zy- in 3D, yz+, yz-, zw+ and zw- in 4D). The hop into the local port uses VC0 of the class.

Route function
--------------

The route for router ``c`` is a function of ``c``, the port ``a`` on which the packet arrives at ``c`` (port 0 for an injected packet), the VC of its class on which it arrives (VC0 for an injected packet), whether the packet is fresh (injected, or re-routed from scratch), the destination, the plane, network and ``suspect`` flag of the route the packet carried before ``c`` (unused for a fresh packet, whose flag is clear), the ordered bit, the extent straps, and the ``usable`` and ``alive`` masks that ``c`` advertises (see Sideband). Freshness and the arrival port are independent inputs. Offsets are ``off[d] = dst[d] - c[d]``. A port ``q`` exists when it is a network port and the neighbor along ``q`` lies inside the mesh. A hop on ``q`` in subnetwork ``s`` is usable when ``q`` exists, ``q`` is not ``a``, and either the ``usable[s]`` bit for ``q``'s direction in ``s``'s plane (ld+, ld-, hd+ or hd-) is set or the neighbor on ``q`` is the destination and bit ``q - 1`` of ``alive`` is set. A route reverses the hop it arrived on only in the return after an hd- hop of the plane before the last (steps 2 and 5) and in the deroute turn of step 8. Plane numbers beyond the build's last plane and destinations outside the extent are not used.

The last plane's hd dimension (y in 3D, z in 4D) is also the hd dimension of the plane before it. Its top row is the set of nodes with ``c[hd] = extent[hd]`` for that dimension, and an ld face of the last plane is the set of nodes with ``c[ld] = 0`` or ``c[ld] = extent[ld]`` for the last plane's ld dimension (z in 3D, w in 4D). We call the face with ``c[ld] = extent[ld]`` the far face, and the destinations in the top row on the far face the far top corner.

The steps below give the route exactly. The testbench reference model implements them and the scoreboard compares every route field the router writes.

1. Arrival. When every offset is zero the route is candidate 0 = port 0, with the plane, network and ``suspect`` of the route before ``c`` (P0, inc and clear for a fresh packet).
2. Plane. A fresh packet starts entering P0. Otherwise it starts in its plane and network. Then, repeated until the plane stays:

   - P0 stays while ``off[x]`` is not zero. With ``off[x]`` zero it stays only for a y-only remainder (every offset but y zero) that lies in its network's direction (y+ for inc, y- for dec, any sign when entering) and whose hd hop is usable in its subnetwork (when entering, the subnetwork of the network that the sign of ``off[y]`` selects). Otherwise the packet enters P1, except for the far face run and the top row detour below.
   - 3D P1 always stays.
   - 4D P1 stays while ``off[y]`` is not zero. Otherwise the packet enters P2, except for the far face run and the top row detour below. 4D P2 always stays.
   - Far face run. A packet in the plane before the last (3D P0, 4D P1) whose own ld offset is zero, whose destination lies on the far face and whose ``off[hd]`` is negative stays in that plane when it is entering it or is in its dec network, and the hd- hop is usable in that plane's dec subnetwork. It makes its hd- hops there and enters the last plane in the destination's row, where a dead ld link is passed by escape E2. Inside the last plane's dec network every way to a far face destination can be cut by one link fault with no way around but back along the arrival hop.
   - Top row detour. A packet that would enter the last plane at ``c`` with ``off[ld]`` not zero (last plane's dimensions) stays instead in the plane before it in its dec network when ``c`` is in the top row with ``off[hd]`` zero, or when its destination is the far top corner and ``c[hd] = extent[hd] - 1``. The hd- hop from ``c`` must be usable in that plane's dec subnetwork. Its only candidate is that hd- hop. When the hop is not usable, the packet enters the last plane. A packet for the far top corner thus enters the last plane at most two rows below the top.

3. Network. A packet entering a plane takes inc when ``off[hd] > 0`` and dec when ``off[hd] < 0``. When ``off[hd]`` is zero it takes the network whose escape exists at ``c``: in a plane that is not the last, dec when ``c[hd] > 0`` and inc otherwise; in the last plane, inc when ``c[hd] < extent[hd]`` and dec otherwise. A packet on the top row detour takes dec. A packet that stays in the last plane's inc network with ``off[hd] < 0`` moves to dec, because it came through escape E2.
4. Destination check. When the destination is the neighbor of ``c`` on port ``q`` and bit ``q - 1`` of ``alive`` is clear, the destination has been seen dead from one of its neighbors. If ``suspect`` was already set, the route is a failure. Otherwise the route sets ``suspect`` and routing goes on, so a destination behind one dead link is reached from another side. ``suspect`` stays set for the rest of the packet's path. The port ``q`` can be the arrival port. Because every neighbor of a dead node sees it dead, a packet for a dead node is sunk at the latest when it reaches the second of them, and earlier where no candidate is left.
5. Hops. In plane ``p`` and network ``n`` with subnetwork ``s``, the ld hop is ld+ or ld- by the sign of ``off[ld]`` (none when zero). The hd hop is hd+ for inc when ``off[hd] > 0`` and hd- for dec when ``off[hd] < 0`` (none otherwise). Let ``uL`` and ``uH`` say that these hops exist and are usable in ``s``, with two changes:

   - Return. In the last plane's inc network a packet that arrived on the hd+ port (it came down by the top row detour or a far face run) may take the hd+ hop back on that port, so ``a`` is not excluded for the hd hop or for escape E2.
   - Hold. A 4D packet that arrives at ``c`` on an x port on VC0 of its class, so it was in P0's inc network before ``c``, and enters P1's inc network with ``off[y] < 0`` (it came through escape E1) has ``uL`` false at ``c``. The hold is keyed on the arrival, not on the route carried, so a re-route at ``c`` keeps it. A y- hop on VC0 right after an x hop on VC0 would close the cycle x VC0, y- VC0, x VC1, y+ VC0, so the packet leaves ``c`` by z+ (hd hop or escape E1) and corrects y after it.

6. Guard. When both hops exist, ``|off[hd]| = 1`` (the hd hop zeroes the hd offset) and ``uL`` holds, the hd hop is offered only when the node it leads to, ``c'``, has an escape in ``p`` and ``n``. In a plane that is not the last, inc needs ``c'[hd] < extent[hd]`` and dec needs ``c'[hd] > 0``. In the last plane, inc needs ``c'[hd] < extent[hd]`` and dec never has one. In addition, in the inc network of the last plane and of the plane before it, a packet for the far top corner is not offered the hd hop while ``uL`` holds and ``off[hd]`` is 1 or 2, so it stays two rows below the top until its ld offset is zero.
7. Face rule, in the last plane only. When both hops exist, ``uL`` and ``uH`` hold, ``|off[ld]| = 1`` and the ld hop leads onto an ld face, the ld hop is not offered (``uL`` becomes false) unless the guard would refuse the hd hop, that is unless ``|off[hd]| = 1`` and either the network is dec or ``c[hd] + 1 = extent[hd]``, or the packet is bound for the far top corner with ``off[hd] = 2``. A packet on a face that arrived there by an ld hop can only deroute back the way it came, so on the fault-free mesh no packet steps onto a face while hd offset remains, except where the guard leaves no other choice.
8. Candidates, in this order:

   - Top row detour (step 2): the hd- hop.
   - Both hops exist: the ld hop when ``uL``, then the hd hop when ``uH`` and the guard allows it. In the last plane's dec network the hd hop is offered only when ``uL`` is false.
   - Only the hd hop exists: the hd hop when ``uH``. Otherwise, in the last plane only, a deroute (the paper's Section 4 rule): ld+ when usable, then ld- when usable. At a node with ``c[ld] = 0`` the arrival port is not excluded for the deroute, so a packet that stepped onto that face by an ld- hop can turn back when the hd link ahead of it fails. The inc network's row ``c[hd] = extent[hd] - 2`` is the exception. There the arrival port is not excluded at the far face instead, and it is excluded at ``c[ld] = 0``, so a packet that stepped onto the far face on its way to the far top corner can turn back. The ld channels of one row of one network then turn back at one face only, so they form no cycle. The same turn at both faces of a row would close one.
   - Only the ld hop exists: the ld hop when ``uL``. Otherwise, when ``off[hd]`` is zero: escape E1 in a plane that is not the last (one hd hop in the network's direction), or escape E2 in the last plane's inc network (one hd+ hop). The escape hop must be usable.

   ``equal`` is set exactly when two candidates are offered in the last plane's inc network or by a deroute.
9. Ordered packets keep candidate 0 only, with ``equal`` clear.
10. Failure. With no candidate the route has ``sink`` set and no candidate. The receiving router sinks the packet whole, returns its credits and pushes a fault record.

Candidate ports that are not valid are zero. Every route, a failure included, carries ``p`` and ``n`` as its ``plane`` and ``net``, except the arrival route of step 1, and carries ``suspect``.

The output VC of candidate ``q`` is the table's VC for plane ``p``, network ``n`` and the dimension of ``q``. The top row detour and the far face run are hd- hops of the plane before the last (3D y- on VC0, 4D z- on VC0), and the return after them an hd+ hop of the last plane's inc network (3D y+ on VC1, 4D z+ on VC1), so they add no dependency from a later plane to an earlier one.

Every epoch's routing function is a subset of one fixed superset: these planes, networks and VC tables plus the deroutes (with their turn at one face per row and network), the escapes, the far face run, the top row detour and the return after them. Its channel dependency graph is acyclic, and labels only prune it. The far face run and the detour add hops only from the plane before the last to the last plane's inc network, the direction the plane order already allows. Apart from the dead-end term of the ``usable`` masks (see Sideband), the edge rules of steps 2, 5 and 7 do not depend on faults, so a packet routed under older labels is never where the newer rules would have kept it away from.

These rules cost some of the fault-free mesh's routing freedom:

- A packet whose source and destination both lie in the top row and differ along the last plane's ld is routed two hops over the Manhattan distance (144 of 4,032 pairs of the 4x4x4 mesh, 324 of 6,480 of the 3x3x3x3 mesh, not counting the far top corner).
- A packet for the far top corner from a source off the far face is routed two hops over the Manhattan distance from the row below the top and four from the top row (96 pairs in 3D, 324 in 4D). Every other pair stays minimal.
- The face rule removes the ld choice of the last plane's inc network where the ld hop would reach a face early, and the far face run removes the last plane's choice for dec packets bound for the far face. Counted over every pair, the fault-free meshes offer 11,036 distinct minimal or detour paths in 3D and 12,767 in 4D, against 11,408 and 13,144 before the far face run and the far top corner rules, and 12,512 and 13,704 before the face rule.

Selection
---------

The route offers the candidates and the router chooses among them when the head is decoded and allocated:

- With ``equal`` clear, candidate 0 is preferred and candidate 1 is taken only when candidate 0's output VC is not free.
- An output VC is free when no packet holds it, its port's link was up in the cycle before, its port is in use (see Sideband), and its port is not held for unconfirmed records (see Link down at the sender). A held port whose link is up still counts as up (see Heads and epochs).
- With ``equal`` set, either candidate whose output VC is free can be taken. At decode the preferred candidate alternates between such heads of one input port, decoded or re-routed, and the local input is one port for both classes. In every cycle the head then waits, the preference for the next cycle moves to the other candidate when that one ranks higher, where an output VC that is free with a credit ranks above one that is only free, and that one above the rest. On equal ranks the preference stays. VC allocation and the speculative switch request use the preference of the cycle.
- An ordered packet waits for candidate 0.
- While the phase is not idle, a candidate whose next-hop route (computed for that port as usual) is a failure is not taken, unless the head has already been re-routed at this router. A head left with no candidate whose port is up and whose next-hop route is not a failure is treated as a head whose every candidate port is down (see Heads and epochs), so it is re-routed once the new labels are stable. A head in idle, and a head already re-routed here, is forwarded on its candidates as they are, and a failure is sunk by the next router. The rule therefore re-routes a head at most once per router and never holds one for good.

Residual failures
-----------------

With one dead link or one faulty node, and a healthy source and destination, every pair of the 4x4x4 and 3x3x3x3 meshes arrives on every path within twice the mesh diameter, and no fault set gives a channel dependency cycle.

A packet already under way when a single fault appears also arrives, unless it was on the failed link or at the failed node. This holds on every mesh whose last plane has at least three rows along its hd dimension (``extent[hd]`` at least 2). With two such rows the far top corner rules have no row ``top - 2`` to turn in, and a packet that stepped onto the far face in the lower row, for the far top corner across the link that fails, is lost. The route enumeration counts 4 such packet states on the 4x2x4 mesh and 9 on the 3x3x2x3 mesh, against 8 and 18 before the far face rules.

With two faults the paper's routing-failure cases of Section 4 remain. For the required corner cases the enumeration finds these failing pairs:

=====================================  =========================  =========================
fault sets                             4x4x4                      3x3x3x3
=====================================  =========================  =========================
two adjacent faulty nodes              8,108 in 72 of 144 sets    12,663 in 126 of 216 sets
two dead links at one node             15,272 in 288 of 528 sets  25,551 in 456 of 972 sets
two or three dead links in one plane   10,473 in 155 of 570 sets  7,018 in 89 of 210 sets
=====================================  =========================  =========================

Two dead links at one node cover every edge and corner node and a destination behind two of its links. The plane sets are every pair of links, and every run of three links around a square, in the plane instance through coordinate 1 of the other dimensions. None of these sets gives a dependency cycle.

Sideband
========

Each network port carries ``sr_sideband_t`` in each direction with no flow control. ``valid`` marks a new word. A router keeps the last word received on each port while that link is up and drops it when the link goes down. It sends its word on a port whose link is up:

- when the word changes, and when the link comes up,
- every ``RefreshPeriod`` cycles,
- in every cycle in which the last word from that port has the router's own advertised epoch and a stability count below the diameter, because that neighbor is labeling the epoch and needs a fresh word for each round,
- when the port's ``toward`` bit differs from the one in the last word sent on that port.

A router sends nothing while it has no epoch (see After reset), and nothing in the cycle it starts an epoch or in the two cycles after, while its shadow labels are refilled. A refresh or a change of ``toward`` that falls in those cycles is sent in the first cycle after them. A word on ``sideband_o`` in cycle ``t + 1`` describes the sender in cycle ``t``, the cycle in which it was built.

``sr_sb_word_t``, from its low bit:

=============  ======  ==============================================================================
field          bits    meaning
=============  ======  ==============================================================================
``epoch``      3:0     sender's epoch
``label``      15:4    sender's label per subnetwork, 2 bits each (0 safe, 1 unsafe, 2 faulty)
``usable``     39:16   per subnetwork, 4 bits: ld+, ld-, hd+, hd- from the low bit
``alive``      47:40   per network port of the sender, bit ``port - 1``: link up and neighbor not faulty
``stability``  53:48   stability count
``removal``    54      the sender is being removed
``settled``    60:55   one more than the hops out to which every router is known to run the sender's epoch
``toward``     61      the sender's output port on this link is in use
``behind``     62      the sender is outside idle and the last word on one of its live ports is far
``reserved``   63      zero
=============  ======  ==============================================================================

Every field but ``toward`` is the same in the words a router sends on all its ports. In the word sent on port ``q``, ``toward`` is set while output port ``q`` is in use, that is while any of these holds:

- an output VC of port ``q`` has been held by a packet since the cycle before (from the second cycle after its VC allocation),
- the output register of port ``q`` holds a flit,
- a tail was sent on port ``q`` in one of the ``LinkLatency + LinkSkew`` cycles before this one (a filled history slot, see Link down at the sender),
- port ``q`` holds unconfirmed records that the controller has not yet taken.

Only node removal reads ``toward``. A change of ``toward`` alone starts no epoch and clears no stability count, and the route computation ignores the bit.

Labels follow the PN fault model of the planar adaptive fault-tolerant routing paper, Section 3, formed separately in each subnetwork. A neighbor counts as faulty when its link is down, when it advertises removal, or when the fault map override names it. Mesh edges are not faults. Every fault-free node starts safe in every subnetwork. A node becomes unsafe in a plus subnetwork when its ld- and hd+ neighbors, or its ld+ and hd+ neighbors, are both faulty or unsafe in that subnetwork, and likewise in a minus subnetwork with hd-. The rule is applied until nothing changes.

Bit ``b`` of ``usable[s]`` is set when the sender's neighbor in that direction of subnetwork ``s``'s plane is alive and safe in ``s``. The ``alive`` mask lets the upstream router tell a destination that is unsafe, and still reachable, from one that is dead.

The ld bits (ld+ and ld-) of the last plane's two subnetworks have one more term, the dead-end term. When the neighbor in the bit's direction lies on the ld face in that direction (its ld coordinate is ``extent[ld]`` for ld+ and 0 for ld-) and has a neighbor in the subnetwork's hd direction (hd+ for inc, hd- for dec), the bit is set only when that hd bit of ``usable[s]`` in the word kept from the neighbor is also set. A packet sent onto the face there could otherwise only turn back. The hd bits have no such term, so the term reads a plain hd bit and needs no iteration. The route function still reaches a destination on the face through ``alive``.

In idle a router advertises its active epoch, its active labels and masks, the diameter as its stability count and its ``settled`` count, with ``behind`` clear. Outside idle it advertises the target epoch, its shadow labels and masks, its stability count and a ``settled`` count of zero, and it sets ``behind`` while the last word received on one of its live ports is far (see Joining parts). The word is built as follows:

- A neighbor's word counts for the word's epoch only. While no word of that epoch has been kept from a neighbor, the neighbor counts as safe in the labels, and as removed exactly when the last word received from it advertises removal, whatever that word's epoch. A neighbor whose link is down or whom ``OVERRIDE`` names counts as faulty.
- The masks follow the labels, with one exception. A port left out of the rounds as flagged with no kept word of the target epoch (see Joining parts) gets its ``usable`` bits and its dead-end term from the labels and the last plane's hd bits of the port's lookahead word (below), and while the port has no lookahead word its ``usable`` bits are clear. The router's own labels still count that neighbor as safe.
- ``alive`` bit ``n`` is set when the neighbor does not count as faulty: the link is up, ``OVERRIDE`` does not name it, and it is not removed by the first rule.
- The bits of every port whose link is down are cleared in ``usable`` and ``alive`` from the cycle the link is seen down, in the active and the shadow word alike. Once the link is up again, the active word has the bits its epoch was run with until the next run. ``OVERRIDE`` and a neighbor's removal change the masks of the next epoch only.
- ``removal`` is set in the words of an epoch that was started while the node-removal command was set. Such a router advertises its own label as faulty (2) in every subnetwork of that epoch.

A word describes the sender in the epoch it advertises. While a router labels a new epoch it advertises that epoch with its shadow labels and masks, because its neighbors label the same epoch from them. The route computation reads the words of the route epoch (see Epoch phases), so a router keeps each neighbor's last word in two banks, one for the active epoch and one for the target epoch. A word whose epoch is neither is dropped from the banks. The router's own word for the route computation is its word of the route epoch, masked as above.

A neighbor that starts an epoch labels it from scratch, so its first words of that epoch can show a node as usable that is unsafe once labeling settles. The route computation therefore reads a neighbor's word only when its labels are final. A word shows stable labels when its stability count equals the diameter. The word given to the route computation for a port, its lookahead word, is the first of these:

- the kept word of the route epoch, when it shows stable labels, or when the router is draining and the word shows a count of at least the diameter minus one,
- the last word received on the port since the link came up that showed stable labels, whatever its epoch, or that was the port's lookahead word by the rule above,
- zero, when the port has neither.

In draining the router's own count has reached the diameter, so its neighbors' labels of the target epoch are final even where their counts are one lower. A neighbor whose labels change clears its count, so its words are not taken again until its count has come back. A lookahead word of an epoch other than the route epoch is used only while no kept word of the route epoch qualifies, for example after a link comes up, when the neighbor advertises only a newer epoch. Routing with its masks is safe because the routes of every epoch are drawn from one superset.

A stable word of any epoch describes final labels of one of the neighbor's own epochs, so it is taken whether it is older, newer or far. A head routed from a lookahead word carries that word's epoch (see Heads and epochs), which is always an epoch of the receiver's own, and the receiver judges it by equality with its own epochs, whatever the sender's epoch state is. The two ends of a join therefore route across the seam as soon as the other end shows stable labels (see Joining parts).

A router uses a network port only while it has a lookahead word for it, because the lookahead route for that neighbor needs the neighbor's masks. Once a port has a lookahead word it has one until its link goes down, so a port in use stays in use while its link is up. After a link comes up, the port is in use once the neighbor advertises stable labels of any epoch, or the router drains the epoch that the neighbor labels. The same holds for each head. A candidate whose port was not in use in the cycle before the head was decoded or re-routed, or in the cycle after, in which its next-hop routes are computed, counts as down for that head until its next re-route, even once the port is in use, because its lookahead route for that port was computed without the neighbor's masks. A head whose every candidate is down in this sense waits and is re-routed as in Heads and epochs.

Labeling works in rounds. A round ends in the first cycle in which, on every port whose ``link_up_i`` was high in the cycle before, a word of the target epoch has been received since the last round ended, and a router with no live link ends a round every cycle. At the end of a round the stability count becomes the smallest of the count plus one, the lowest count kept from a live neighbor plus one (a live neighbor with no kept word of the target epoch counts as zero), and the diameter. A port is left out of both when its last word is far, or when that word has ``behind`` set and an epoch that the router's target beats (see Joining parts). A router whose every live neighbor is left out ends a round every cycle, as a router with no live link does. A change in a kept neighbor label or removal flag, in a kept neighbor's hd bits of the last plane's ``usable`` masks, in whether a neighbor counts as faulty (its removal flag taken from its last word included), or in the router's own shadow labels, clears the count and the round. Words kept at the start of an epoch count for the labels but not for the first round.

Pipeline and latency
====================

A head presented on ``flit_i`` in cycle ``t`` is presented on ``flit_o`` of the chosen port in cycle ``t + 4`` on an idle router, and an injected head taken in cycle ``t`` is presented in ``t + 4`` as well. A head bound for the local port is presented on ``eject_flit_o`` with ``eject_valid_o`` in cycle ``t + 4``. Body flits follow at one per cycle when credits allow, so a 17-flit packet leaves on 17 consecutive cycles. A packet queued behind another in the same VC leaves at the earliest two cycles after that packet's tail, so a VC streaming back-to-back packets loses one cycle per packet. Behind a single-flit packet it leaves at the earliest three cycles after that flit, because the VC keeps the flit until the pins confirm that it was sent (see Link down at the sender).

An input port decodes at most one head per cycle. A head is ready for decode in two ways. A bypass head enters an empty VC and is ready in its stage-2 cycle. A VC whose single-flit packet was read in the cycle before counts as empty here once the flit is confirmed sent. A queued head is at the front of its VC, either behind a tail (ready at the earliest in the cycle that tail is read, or in the cycle after when the tail is a single-flit packet) or as a bypass head that was not decoded in its stage-2 cycle. A bypass head is decoded before queued heads, except in the cycle after a bypass was decoded while a queued head was ready. In that cycle a queued head is decoded instead, so neither kind can be starved. Among queued heads the lowest VC goes first.

A head whose route has ``sink`` set is decoded like any other head and is never allocated. From the cycle after its decode its VC drops one flit per cycle up to the tail, each flit at the earliest in the cycle after it was written to the buffer. A drop takes the cycle only when no flit read in the previous cycle is being freed, and among sinking VCs the lowest goes first. The credit of a dropped flit is driven in the next cycle, as for a flit sent onward. A head queued behind a dropped tail is ready in the cycle after that drop.

=====  ==================================================================================
stage  work
=====  ==================================================================================
1      input register at the pins (the local port computes its route here instead)
2      buffer write, head decode at the front of the VC, preferred candidate chosen
3      VC allocation, switch allocation with speculation, next-hop routes for both candidates
4      buffer read, crossbar, header rewrite, output register
=====  ==================================================================================

Shared resources
================

Where requests meet on one resource the outcome is as follows.

- Two heads want one output VC: the older head wins, where a head whose ``age`` has its top bit set is older, and ties are broken round-robin. Which of two equally old heads wins is free. The loser waits, or takes its other candidate.
- A speculative and a normal request want one output port: the normal request wins in both arbiter stages, whatever the ages. A head requests speculatively only when its preferred output VC is free and has a credit. A speculative grant is used only when the same head wins VC allocation on that port in the same cycle.
- Two flits want one output port: normal requests beat speculative ones, then older beats younger, then round-robin.
- The two classes at the local port never share a resource. Each has its own input VC, output VC and eject queue.
- A body flit and a head of another VC want one input port's read: the input stage of the switch allocator picks one per cycle, normal before speculative.

A network input port requests its own port only as the last plane's hd+, ld+ or ld- port, where the route function reverses a hop (steps 2, 5 and 8), and the allocators accept no other request back to the arrival port. The local input requests the local port for a packet sent to its own node.

Epochs, link down and records
=============================

Epoch phases
------------

A router is always in one of three phases. The epoch state is carried to every port as ``sr_epoch_state_t``.

============  ================================  ==================================================================
phase         epochs                            what happens
============  ================================  ==================================================================
idle          active = target = route           routes use the active labels
labeling      target newer than active,         new labels form in the shadow set from the neighbors' words of
              route = active                    the target epoch, routes still use the active labels
draining      route = target                    new labels are stable and new routes carry the target epoch,
                                                heads with an older epoch drain
============  ================================  ==================================================================

- A local trigger is a change of ``link_up_i`` on any network port, a write that changes the fault map override, and a change of the node-removal command, set or cleared. In idle it starts epoch ``active + 1``. In labeling or draining it starts ``target + 1``. The controller sees a ``link_up_i`` change one cycle after the pin and an ``OVERRIDE`` change in the cycle the new value reaches it.
- A neighbor word whose epoch is newer than both ``target`` and ``active`` starts that epoch. A word eight or more epochs after ``active`` is never started, and the router handles it as in Joining parts. When the words of several ports are newer in one cycle, the newest epoch is started. Starting an epoch always enters labeling from scratch, clearing the target bank, the round and the stability count.
- A local trigger while ``target`` is seven epochs ahead of ``active`` starts nothing. It is held until the router runs ``target``, and the router then starts ``target + 1`` in the next cycle. An epoch number is therefore labeled at most once at each router, and the serial comparison always holds between ``active`` and ``target``. The held change still reaches the labels of ``target``, because they follow the link state and ``OVERRIDE`` in every cycle, and neighbors that have already run ``target`` relabel by the next rule. A change of the removal command reaches ``target + 1`` only.
- An idle router starts ``active + 1`` when a neighbor word of the active epoch differs from the kept word the epoch was run with, in its labels, its removal flag or the last plane's hd bits of ``usable``. A port without a kept word counts as safe, not removed and with both hd bits set. The start is offered like a newer neighbor epoch. It repairs labels run with a far port left out of the rounds (see Joining parts), labels run with a neighbor whose own labels of that epoch changed once a flagged router caught up, and labels that a held trigger changed after the run. Without these, the only such difference is a neighbor's hd bits masked at a link fall, and that neighbor starts the same epoch for its own trigger.
- The last word on ``sideband_i`` of a port up to cycle ``t`` is judged in cycle ``t + 1`` against the epoch state of that cycle, as newer, far, eight after ``target`` (see Joining parts) or differing from the word the epoch was run with. The controller takes the offer in ``t + 2`` only while the offered epoch is newer than its own ``target`` and ``active`` of that cycle, and an epoch that it starts is ``target`` from ``t + 3``. A word on ``sideband_i`` in ``t + 1`` or later does not change that start. A judgment made in the first cycle in which ``target`` shows a start offers nothing, and the word is judged again in the next cycle. The same cycles hold for the newer word, the far word in idle, the step and the relabel, and they agree with Node removal, where a word counts from the second cycle after it is on ``sideband_i``.
- Triggers and a newer neighbor epoch seen in the same cycle start one epoch: the neighbor's epoch when it is newer than ``target + 1``, and ``target + 1`` otherwise.
- Epochs are 4-bit counters compared by serial arithmetic: ``a`` is newer than ``b`` when ``(a - b) mod 16`` is 1 to 7.
- Labels are stable when the stability count reaches the mesh diameter. The router then enters draining. A label change seen in draining clears the count, and the router returns to labeling and routes with ``active`` again. It also returns to labeling when a round ends with a count below the diameter, as after a neighbor restarts the target epoch from scratch.
- In draining the router runs the target epoch in the cycle after no input VC holds an old-epoch head (below) and no port is left out as flagged or has been since the last round ended (see Joining parts). Running means the active labels take the shadow labels, the target bank of kept words becomes the active bank, ``active`` takes ``target`` and the phase returns to idle. An epoch-change record is pushed and the ``EPOCH`` interrupt status bit is set in the same cycle.

Joining parts
-------------

Two parts of the mesh that are cut apart number their epochs on their own, so when a link between them comes up their epochs can lie any distance apart. Both ends see the rise as a local trigger, which keeps the distance. The ends then agree on one winning epoch by an order in which exactly one of two different epochs wins, and the losing part moves forward to it in steps that keep the serial comparison between its ``active`` and ``target``.

- Epoch ``a`` beats epoch ``b`` when ``a`` is newer than ``b``, or when ``(a - b) mod 16`` is 8 and bit 3 of ``a`` is set.
- A neighbor word is far when its epoch beats ``target`` and ``(epoch - active) mod 16`` is 8 to 15. It cannot be started, because ``target`` would then lie more than seven epochs after ``active``.
- In idle a far word starts ``active + 1``, as a newer neighbor epoch would. A newer word on another port takes precedence.
- Outside idle a far word exactly eight epochs after ``target`` starts ``target + 1`` in the same way, unless ``target`` is seven epochs after ``active``.
- Outside idle a port whose last word is far is left out of the rounds and of the lowest neighbor count. The neighbor counts as safe, as any neighbor with no kept word of the target epoch, and the router labels and runs its target epoch with the rest of its part. A router whose every live neighbor is far ends a round every cycle.
- After that run the far epoch is at most eight epochs after ``active``. At eight it is still far and the router steps once more, and otherwise it is newer and the router starts it. A router of the losing part therefore runs at most two epochs of its own before it starts the winning one.
- Outside idle a router sets ``behind`` in its words while the last word received on one of its live ports is far.
- Outside idle a port whose last word has ``behind`` set and an epoch that ``target`` beats is left out of the rounds and of the lowest neighbor count, as a far port is. While no word of the target epoch has been kept from the flagged neighbor, it counts as safe in the router's own labels, and the router's ``usable`` bits toward it come from the labels of the port's lookahead word (see Sideband). An older word without the flag is waited for in the rounds, as for any neighbor that catches up.
- A router does not run its target while a port is left out as flagged, nor before a round has ended with every such port counted again. It can reach the diameter and drain meanwhile, so its words show stable labels, and it routes and re-routes with its new labels as any draining router does.

The flag ends a wait that would otherwise close a cycle. A router with a far neighbor cannot start the far epoch before it runs its target, and its drain can wait on an old-epoch head queued behind a head whose only candidate is the port to that neighbor. After that port's link comes up, the port comes into use once the neighbor advertises stable labels of any epoch (see Sideband). The neighbor leaves the flagged router out of its rounds and its count reaches the diameter, so the port comes into use. The flagged router drains, runs its target and starts the far epoch or steps toward it, and once its words of that epoch are kept the neighbor counts it again and runs the epoch with it. The same holds for the losing end of a join and for a router whose held drain keeps it seven epochs ahead of its active one while its neighbors move on.

The neighbor needs only the flagged router's run, and the flagged router needs only the neighbor's stable words. The flagged router's drain can still wait on the neighbor's buffers, when an old-epoch head queues behind a worm that waits for credits from the neighbor. A head at the neighbor that waits for a re-route, which labeling defers to draining, would then hold both routers. The neighbor therefore drains while it leaves the flagged router out, and only its run waits. The heads the neighbor sends to the flagged router carry the epoch of the flagged router's word they were routed from, one of its own, and the flagged router honors, drains or re-routes them by that epoch (see Heads and epochs). The heads the flagged router sends to the neighbor carry the neighbor's far epoch, which is the neighbor's own. The neighbor does not run while it leaves the flagged router out, so every epoch it runs was labeled with the flagged router's word of that epoch, and Node removal rests on this.

While the neighbor drains with the flagged router left out, its labels count that router as safe, as labeling from scratch does, so they only rise toward the fixpoint once the router catches up. A flagged router's own labels never serve as input to the neighbor's labels, because the flagged router's labels can rest on the neighbor's earlier ones, and two routers that fed each other's unsafe labels across epochs could keep a pair unsafe after the fault behind it was gone. The neighbor's ``usable`` bits toward the flagged router do come from the flagged router's lookahead word, so the hops it offers into that router agree with the masks the next-hop route is made from, and a destination behind a flagged router stays reachable through it. The neighbor's own labels can then be less unsafe than the fixpoint where a fault beyond the flagged router makes the neighbor unsafe, and until the run a router further out can route a packet into the neighbor toward a hop it does not offer. A change of the flagged router's lookahead word changes only those masks and clears no stability count, because the lookahead word of a flagged port is its kept word of the active epoch while the neighbor labels and its last stable word while the neighbor drains, and a count cleared on every such change would keep the neighbor from draining. Routers further out relabel by the rule of Epoch phases when the neighbor's labels of the epoch change.

A far epoch exactly eight after ``target`` is not newer than ``target``, so such a word starts ``target + 1`` where it can, and the router then labels with its neighbor in the usual way. A router whose target is already seven ahead cannot step. Its far neighbor's stable words are its lookahead words for that port, as any stable word is, so a head waiting for the port is allocated and the old-epoch head behind it reaches the front.

Every start is newer than the ``target`` it replaces, so epochs never go backward at any router, ``target`` stays within seven epochs of ``active``, and the drain rule and the re-route of old heads hold unchanged. The labels of a stepping epoch count the far neighbor as safe, so they can differ from the fixpoint of the joined mesh. They are replaced by the labels of the winning epoch in the next labeling. Until then a packet can be routed into a dead end next to the far neighbor and sunk with a routing-failure record. When a trigger moves the winning part on while the losing part runs a stepping epoch, the losing epoch can become the winning one instead. The far neighbor then starts it and sends words of the losing router's active epoch, and the losing router relabels when they differ from the safe neighbor it ran with (see Epoch phases).

Each end of a seam uses the seam port once the other end shows stable labels of any epoch (see Sideband), and the heads it sends carry the epoch of the word they were routed from, which is the receiver's own. A head that crosses the seam therefore carries the epoch of the labels its route was made from, and the receiver judges it by equality with its own epochs. The winning end does not wait for the losing part to catch up before it routes into it, so a packet for the losing seam router, or one that the losing router's labels lead on, leaves the winning end even while the losing router's drain waits on worms inside the winning part. Heads for the other part with no candidate in use wait, as they did while the parts were cut apart.

The join order is total but not transitive. Three or more parts that meet in a cycle within one join each see the next part as far and the one before as flagged. Every seam router then leaves both seam neighbors out but does not run while the flagged one is left out, so the routers of the cycle can wait on each other for good. An example is a 2x2x3 mesh with every x and y link down, whose four columns run epochs 14, 2, 6 and 10 when the four z = 0 links of the ring rise in one cycle. This version does not resolve such a cycle, which needs an order of parts that does not wrap. It is a known hang.

Heads and epochs
----------------

A forwarded head carries in its ``epoch`` field the epoch of the lookahead word its next-hop route was made from (see Sideband). That word describes the receiver, so the field is always one of the receiver's own epochs and is never newer than the labels that routed the head. It can be any distance behind the receiver's epochs, because a stable word of any epoch is a lookahead word, so the receiver judges it by equality only:

=====================================  ==================================================================
head ``epoch``                         at the receiving router
=====================================  ==================================================================
equal to ``target``                    current, its route is honored
equal to ``active``, not ``target``    old, its route is honored, and the drain counts it until allocated
equal to neither                       stale, re-routed, and the drain counts it until re-routed
=====================================  ==================================================================

A head ejected at the local port is delivered as it arrived (see Header).

- Drain. An input VC holds an old-epoch head when, outside idle, it holds a head not yet allocated an output VC whose ``epoch`` is not ``target``. The router does not run the target epoch while any input VC, the local input included, holds one.
- A stale head, whose ``epoch`` is neither ``active`` nor ``target`` when it is decoded or when it returns to waiting after its port went down (see Link down at the sender), is re-routed at this router: its route is recomputed from the router's own word of the route epoch as a re-route (see Route function), and it carries ``route`` from then on.
- A head whose every candidate port is down waits in its VC without blocking the other VCs. It is re-routed in the first cycle in which the phase is draining or idle, and from then on it does not count as an old-epoch head. It is never dropped for that reason.
- A port held for its unconfirmed records counts as up here while its link is up, unless the candidate counts as down for its head under Sideband, because its port was not in use when the head's routes were made, or because its neighbor is dead in the route epoch (below). A head whose only candidates are on held ports whose links are up is not re-routed. It keeps requesting them, and it can be allocated once the hold has ended, the port is in use and the VC's credit-init has been taken. A held port whose link is down counts as down.
- A re-route that ends in a failure sinks the packet with a routing-failure record.

We add these rules for the input ports:

- A head is held by its VC from the cycle it is written to the input buffer, whether or not it has reached the front. Heads from one neighbor do not always carry their epochs in order (a head routed while the neighbor labeled can follow one routed after its labels became stable), so every held head has its own old bit. The bit is set when the head is written with an epoch other than ``target``, and set for every held head when ``target`` changes. It is cleared when the head is decoded with the epoch ``target``, allocated, or re-routed. A head that returns to waiting after its port went down (see Link down at the sender), whether it was read and not sent or not yet read, is no longer allocated, and its bit is set again when its epoch is not ``target``.
- A re-route recomputes the route for this router with the arrival port and arrival VC of the head, not fresh, from the plane, network and ``suspect`` of the route the head carries. A head whose ``epoch`` differs from the epoch it is re-routed under has ``suspect`` cleared first, because the fault that set it may have been repaired. At the local input the head is re-routed as fresh.
- The own word that the route computation reads describes the route epoch, which is ``active`` while labeling. A head that needs a re-route while labeling still waits at the front of its VC, with no VC request, until the phase is draining or idle, so that it is re-routed with the new labels once.
- An input port re-routes one head at a time, lowest VC first. The first VC request after a re-route comes at the earliest three cycles after the VC asked for it. In the cycle a result is applied no other head is decoded at that port, and a head that was ready for decode stays queued.
- The ``epoch`` written into a forwarded head is the epoch of the lookahead word of the chosen candidate's port in the cycle after its decode or re-route, in which its next-hop routes are computed from the lookahead words (see Sideband).
- A candidate whose port has its bit clear in the ``alive`` mask of the router's own word of the route epoch counts as down for its head, whatever route the head carries, so no output VC toward a neighbor that is dead in the route epoch (removed, named by ``OVERRIDE``, or behind a dead link) is allocated. The input port sees the mask through a register, one cycle late, as it sees ``port_up``. An output VC already held toward that port keeps its worm.
- Epochs are 4-bit numbers, so a head's ``epoch`` is misread when the receiver has moved sixteen or more epochs past it before the head is decoded, and it then equals ``active`` or ``target`` by wrapping. A head that is allocated at the sender and waits there unsent while the receiver runs sixteen epochs breaks the rule, and nothing in this version bounds that wait.

A head that waits at the front of its VC while the router is draining is allocated an output VC or re-routed within B = R + G cycles. The count starts in the later of the cycle the router enters draining and the cycle the head starts to wait (after its decode, or after it returns to waiting when its port went down). The two terms are:

- R = 12, the longest a re-route request waits for its result. An input port re-routes one head at a time, lowest VC first, and each re-route takes three cycles from the pick to the applied result, so a head waits for at most one re-route of each of the port's other three VCs and then for its own. This holds while each of those VCs asks for one re-route in that time.
- G, the longest a head can keep a VC request up without a grant. It is set by the output side, that is by how long the output VCs the head can take stay held and by how many heads of its class win them first. The allocator orders the heads by age and round robin, but the time an output VC stays held depends on the network downstream, so G is a condition on the outputs and not a property of the input port.

A waiting head asks for an output VC or for a re-route in every cycle after its first. Its candidates are settled two cycles after its decode. In draining a candidate port can come into use but cannot go down, because a port going down is a local trigger and a neighbor that dies in the route epoch changes the labels, and either returns the router to labeling by the cycle in which the input ports see it. The head therefore asks for a re-route for at most R - 1 cycles, and then, if a candidate port comes into use, for an output VC for at most G cycles, and the grant or the re-route result comes in the next cycle.

B covers the head at the front of its VC only. A head queued behind an earlier packet of its VC also waits for that packet to leave, which depends on the credits of the packet's own output port.

Epoch-change indication
-----------------------

``epoch_change_o`` rises in the cycle after the router leaves idle and falls in the cycle after the router is idle and its own ``settled`` count equals the mesh diameter plus one, so every router of the mesh runs the epoch. While it is high, the local input takes no ordered head (a packet already started completes). An unordered head is taken as usual.

``inject_ready_o`` is a register and cannot look at the offered flit. So while ``epoch_change_o`` is high, and in the first cycle after it falls, a channel between packets raises ``inject_ready_o`` only in the cycle after the NI offered an unordered head on it. The NI must therefore keep offering a head until it is taken.

``epoch_change_o`` is high from reset until it first falls. A router's ``settled`` count is zero outside idle. In idle it is one more than the lowest ``settled`` among the last words from its live neighbors, counting as zero a neighbor whose word has another epoch, and it is capped at the diameter plus one. A router with no live link advertises the diameter plus one.

After reset
-----------

A router leaving reset has no epoch. It takes the first word on any live link as its epoch and labels it, and its local input takes no head until it has run that epoch. A router that still has no epoch ``4 * RefreshPeriod`` cycles after reset starts epoch 0 and labels it like any epoch, so with no live link it runs it once its count reaches the diameter, one round per cycle.

A router without an epoch sends no word, so in a mesh that leaves reset together nobody would send first. A router therefore also starts epoch 0 when it has received no word in ``2 * RefreshPeriod`` cycles during which at least one of its links was up, and labels it with its neighbors like any epoch. A neighbor that holds an epoch sends on a link within ``RefreshPeriod`` cycles of the link coming up, so a router that joins a running mesh hears it before this limit.

A router whose links are all down marks its epoch as alone. While alone it adopts the epoch of the first word it receives on a link that comes up, whatever the serial comparison says, and the mark is cleared. The adoption is a join, as after reset: ``active``, ``target`` and ``route`` all take the adopted epoch, the router labels it, and it runs it as its next epoch without a new number. A single router that was cut off, or reset while the mesh moved on, thus joins at once. A part of several routers joins by the steps of Joining parts instead, because its routers hold heads routed between them.

Until its first run a router keeps ``active``, ``target`` and ``route`` equal to the epoch it is joining. It shows phase labeling, then draining, and a trigger or a newer neighbor epoch moves all three epochs together. Link changes before the router has an epoch are no triggers. An epoch adopted while alone is joined in the same way: all three epochs take it, and the local input takes no head until the router has run it. A local trigger in the cycle of the adoption starts the adopted epoch plus one instead.

Link down at the sender
-----------------------

In the first cycle in which ``link_up_i`` of an output port is low, every output VC of the port is released and its credits are cleared (the port then waits for credit-init, see Credit-init). For each packet that held one of those output VCs:

- If its head was sent, the packet is cut and gets exactly one cut record. The input VC that fed it drops the rest of the packet's flits up to and including the tail as they arrive, returns their credits, and pushes the cut record, unless it had already read the tail (see below). The neighbor appends a poisoned tail (see the receiver below).
- If its head was not sent, the packet stays whole in its input VC with its head at the front and is allocated again, possibly on its other candidate. Nothing is recorded.

The input VC sees ``port_up`` of its output port through a register, so it acts one cycle late, except where it confirms a flit on the pins:

- A head read in cycle ``t`` is sent when its port is up in ``t + 1``. Otherwise its slot is kept and the VC's front returns to it in ``t + 1``. A flit of the same VC read in ``t + 1`` is read again later, and a head queued behind the packet is not decoded in ``t + 1``.
- A single-flit packet is treated the same way. Its VC holds it until ``t + 1``, so when it was not sent it waits for allocation again with its flit at the front, and nothing is recorded.
- A tail of a longer packet read in cycle ``t`` and not sent in ``t + 1``, whose head was sent before ``t``, ends a packet whose head was sent, so the packet is cut. A tail read in the cycle after its unsent head was read is read again with the rest of the packet and records nothing. The VC has already left the packet and records nothing, even when it saw the port down in ``t``, so the input port pushes the cut record on its behalf, with the output port and output VC as for any cut. A poisoned tail is treated the same way.
- A VC that holds an output VC and has not read its head returns to waiting in the cycle after it sees the port down.
- A VC whose head was sent stops requesting the switch, and starts dropping, in the cycle after it sees the port down.
- A waiting head does not request a candidate whose port is down, and prefers the other candidate.

The output port also reports, with one unconfirmed record each, the packets whose tail was sent on the port in the ``LinkLatency + LinkSkew`` cycles before the link fell (22 cycles), because those flits can be lost on the wire. A packet that did arrive whole can therefore also be reported as unconfirmed.

The output port keeps one history slot for each of those 22 cycles, holding the packet whose tail was sent in that cycle. At the link drop the filled slots become the unconfirmed records. The window stops from the drop until the last record is taken, and a slot empties when its record is taken, so a second drop in that time adds no record. Until the last of them has been taken by the controller, the port allocates no output VC and sends no flit, even when the link is up again, because a new tail would overwrite a record that still waits. While the port is held its output VCs are not free, so waiting heads take their other candidates (see Selection).

Let ``d`` be the first cycle in which ``link_up_i`` is low. When at least one slot is filled, the port is held from ``d + 1``. It offers its first record in ``d + 2`` and each further record in the cycle after the one before it is taken, and its output VCs can be free again from the cycle after the last record is taken. With ``k`` records (at most 22) and the controller's bound ``S`` of Fault records, the output VCs can therefore be free again at the latest in cycle ``d + 2 + k * S + e``, where ``e`` is the number of cycles from ``d`` on in which the router runs an epoch. With 22 records and no epoch run that is ``d + 288`` in the 3D build and ``d + 376`` in the 4D build.

Link down at the receiver
-------------------------

In the first cycle in which ``link_up_i`` of an input port is low, every input VC of the port that holds a packet whose tail has not arrived gets a poisoned tail. It is sent after the last flit received, as a tail flit with ``poison`` set and zero data, and follows the packet to the NI. It needs no buffer slot, so it is sent even when the VC holds no flit. One truncation record is pushed per such packet. A packet that is already being sunk stops without a poisoned tail or a second record. A packet counts as being sunk here when its head was decoded as a routing failure in or before the first cycle in which ``link_up_i`` is low, or when its output port went down at least one cycle before its input link.

A head whose tail has not arrived when its link falls is truncated in the same way, whether or not it has been allocated.

The poisoned tail is read through the switch like any flit of its VC, and returns no credit. When it is caught unsent at the next port, the input port pushes the cut record (see Link down at the sender). A packet being sunk (routing failure or cut) whose tail will not arrive ends with its last flit received. The VC's credit-init bit stays low until its poisoned tail has left the VC (sent, or dropped because the packet is sunk or cut) and its truncation record has been taken, so the next packet on the VC never needs a second truncation record while the first waits.

Node removal
------------

Setting the removal command (``REMOVAL`` bit 0) starts an epoch, and the router sets ``removal`` in the words of every epoch it starts while the command is set. Its neighbors then count it as faulty and route around it. Its local input takes no new head from the third cycle after the access phase of the write that sets the command (a packet already started completes), and it keeps forwarding everything it holds. Clearing the command ends the removal and starts another epoch.

The removal is complete in the first cycle ``c`` in which all of these hold:

- The router has been idle since ``c - 1`` or earlier, and its active epoch was started while the command was set.
- The controller sees no local trigger in ``c`` and has no trigger held (see Epoch phases), and ``link_up_i`` of every network port has the value it had in ``c - 1``.
- The last word received from every live neighbor has the router's active epoch, a ``settled`` count of at least 1 and ``toward`` clear. A neighbor is live while ``link_up_i`` of its port is high. A router with no live neighbor meets this term.
- Every input port, the local input included, is empty. No input VC holds a flit, an output VC or a pending poisoned tail, and the input register holds no flit.
- No network output port is in use in the sense of ``toward`` (see Sideband).
- Both eject queues are empty.
- No input port and no output port offers a record to the controller.

The controller's ``removal_done`` status rises in ``c + 1``. ``REMOVAL`` bit 1 follows it until the command is cleared, and its rise sets the ``REMOVED`` interrupt status bit. A clear of the command whose access phase falls in ``c`` wins, so neither bit 1 nor ``REMOVED`` is set. The conditions of ``c`` are read from registers, so a neighbor's word counts from the second cycle after it is on ``sideband_i``, and the words of ``c`` are those received up to ``c - 2``.

Completion is exact. From ``c`` on, while the command stays set, no flit enters the router, none is left inside it or on a link from it, and no packet record of it is still to come (an epoch-change record still follows each later epoch). The argument follows.

- A neighbor runs an epoch started while the command was set only after it has kept the node's word of that epoch, because a round needs a word from every live port that is not left out, and a neighbor does not run while it leaves a flagged port out or before a round has counted it again. That word advertises removal. Without a kept word of its target the neighbor takes the node's removal flag from the last word received from it (see Sideband), whatever that word's epoch, and every word the node sends advertises removal from its first epoch started while the command was set. So the node's ``alive`` bit is clear in the neighbor's own word of the route epoch from before the run, and in every later epoch while the command is set, whichever part numbers the epochs. A kept word that advertises removal changes the labels, so the count is rebuilt in rounds after it, and the input ports, which see the mask a cycle late, see it clear by the cycle of the run.
- A candidate toward a port whose ``alive`` bit is clear in the own word of the route epoch counts as down (see Heads and epochs), whatever epoch and route the head carries, so no output VC toward the node is allocated in the cycle of the run or after it. A head that waits for it is re-routed from the neighbor's own word, which does not name the node. The words that the neighbor builds in those cycles show the run (``settled`` at least 1 appears at the earliest in the word built in the cycle after the run), and every allocation toward the node was made before the run, so it shows as a held output VC in every word built after the run. This settles the case of an allocation in the same cycle as a word with ``toward`` clear: a word that counts is built after the run, when no such allocation can be made. ``toward`` therefore falls at most once after the run, and a neighbor's word with ``settled`` at least 1 and ``toward`` clear stays true for as long as the command is set and the link stays up.
- ``toward`` clear in the word built in cycle ``t`` means that no flit was on the neighbor's pins toward the node in cycles ``t - LinkLatency - LinkSkew`` to ``t``, and that no output VC toward it is held. Each flit reaches the node's pins within ``LinkLatency`` cycles, so every flit the neighbor sent on the link was at the node's pins by ``t - LinkSkew``, and is inside the node (input register, buffer, a later port or an eject queue) or has left it before the word is received. The empty terms then cover it. The rule needs no bound on sideband latency.
- The node's own output ports are not in use, so every flit it sent reached the neighbor at least ``LinkSkew`` cycles before ``c``, and a link that falls after ``c`` finds no worm to cut and no tail to report as unconfirmed.
- A waiting head at the neighbor is not shown in ``toward``. Before the run it cannot count, because the neighbor's words show ``settled`` zero, and after the run it cannot be allocated toward the node. The rule therefore needs no quiet window and no count of queued heads.

A local trigger at the node starts a new epoch, so the first term fails until that epoch has been run and every live neighbor shows it run. The trigger term covers the cycles before the controller leaves idle. It is needed because a tail caught unsent at a port whose link fell is queued as a cut record in the second cycle after its read, when its VC is already idle (see Link down at the sender), and that record is offered a cycle later.

Link down during a removal:

- When the node sees the link to a neighbor fall, that neighbor stops being live and the node starts a new epoch, still with ``removal`` set. The worms cut at the node's output port, the unconfirmed records of its history, and the poisoned tails and truncation records at its input port must all have left before completion, by the terms above.
- Nothing is delivered to the node after it sees the link down, and nothing sent before the fall is delivered after the link comes back up (see Link contract). A flit on the wire at the fall is therefore lost, and it is reported by the neighbor's cut or unconfirmed record, not by a late arrival at the node.
- The neighbor can see the fall up to ``LinkSkew`` cycles later than the node and can send in those cycles, but only on an output VC it allocated before its run, and nothing of that reaches the node.
- When the link comes up again before completion, both ends take it as a local trigger. The neighbor counted the node as faulty while the link was down and in each later epoch sees it advertise removal, so it again routes nothing toward it, and completion waits for its new words.
- A link that falls after completion changes nothing at the node. Bit 1 stays set while the command is set.

A neighbor whose words are far (see Joining parts) never shows the node's active epoch, so a removal waits until the parts agree.

Fault records
-------------

Ports push records into one queue of ``RecordDepth`` entries in the reconfiguration controller. At most one record enters per cycle. Records offered in the same cycle enter in an order that is free, and none is lost while the queue has room. A record offered while the queue is full is dropped, the overflow count increments and the ``OVERFLOW`` interrupt status bit is set.

A port holds its record until the controller takes it, and the controller takes one record per cycle, serving its record sources in round-robin order. The sources are every input port, the local input included, and every network output port, ``S`` = 13 in the 3D build and 17 in the 4D build. A record offered in cycle ``t`` is taken at the latest in the ``S``-th cycle from ``t`` on in which the router runs no epoch. A record is taken whether or not the queue has room, so a port never waits on a full queue. The epoch-change record enters in the cycle the router runs the epoch, and no port record is taken in that cycle.

=================  ========================  ==========================  ==============================
kind               pushed by                 ``port`` and ``vc``         ``src``, ``dst``, ``tag``
=================  ========================  ==========================  ==============================
0 routing failure  router that sinks it      input port and input VC     from the header
1 cut              input VC feeding the cut  output port and output VC   from the header
2 unconfirmed      output port               output port and output VC   from the header
3 truncation       receiving input VC        input port and input VC     from the header
4 epoch change     reconfiguration control   0 and 0                     zero
=================  ========================  ==========================  ==============================

``epoch`` of a packet record is the router's ``active`` epoch when it is pushed, and of an epoch-change record the epoch that became active.

Each input VC keeps at most one packet record (routing failure or cut) and one truncation record, and the input port queues up to four cut records of tails caught unsent. The port offers them one at a time, the queued cut records first, then truncations, then the lowest VC, and holds each until the controller takes it. A record on offer has left its queue, so the four places of the cut-record queue, and the count of records that wait in it below, do not include it. A VC whose packet record still waits decodes no further head, and the other VCs go on.

Several output ports that fall within a few cycles can catch more unsent tails of one input port than the queue holds. So while two or more cut records of tails wait in the queue, no VC of the port that holds an output VC requests the switch. Heads that wait for an output VC still make their requests, the speculative switch request included. A tail caught unsent is queued in the second cycle after the request that read it, and the port reads at most one flit per cycle. Between a request made with at most one record waiting and the queueing of its own tail, at most two other tails are queued, so the queue always has room and no record is lost. The stall ends at the latest when four more records of the port have been taken, because a record of another kind can be on offer when the tails are queued.

Protocol model
--------------

Two rumur models are run by ``make model``, outside CI, one after the other on two threads. The message model is run twice, over its start modes 0 to 13 and over mode 14, the flagged relabel run, and both runs must hold every property. Each run must finish within five minutes, so both models are cut down. The figures below are from ``make model``. Its times were taken on a shared machine under load.

==================================  =========================================================================  ========  ======  ============================
model                               size and scope                                                             states    time    result
==================================  =========================================================================  ========  ======  ============================
``sr_epoch_messages``, modes 0-13   2x2x3 mesh, lock-step cycles, one fault plus the same link back up,        76,934    91 s    no error
                                    two parts 8 or 9 epochs apart joined by one link, two parts joined by
                                    two links with the losing seam router held seven ahead, a fault and the
                                    link back up at a router seven ahead whose drain is held, a removal at a
                                    router seven ahead whose drain is held, a router draining with two
                                    flagged neighbors, and a removed node that leaves its neighbor out as far
``sr_epoch_messages``, mode 14      the flagged relabel run                                                    2,795     1 s     no error
``sr_epoch_pipeline``               one corner router, one subnetwork, read stage and write stage              221,305   149 s   no error
==================================  =========================================================================  ========  ======  ============================

The message model checks that labels declared stable equal the PN fixpoint of the fault map, that no router is stable while a change still propagates, that epochs never go backward, that no old-epoch route is honored after a router runs the new epoch, and that every router runs the newest epoch within a bound of 80 cycles. It also checks that every forwarded head carries an epoch that is not newer than the target of its receiver, so the receiver can order it against its own, that no head enters a removed node once its removal is complete, that a removed node's ``alive`` bit is clear in every neighbor's word of the route epoch from its completion on, and that no head whose destination is reachable over live links is sunk. It leaves out two independent faults, fault map override writes, joining after reset, separate usable masks, the fall of the epoch-change indication and the ordered fence, and wrap past 16 epochs. Faults are limited to four links around (0,0,1) and (0,1,1), removals of those nodes and, in the removal runs, the removals of (1,1,2) and (0,0,0). The far end sees a change 0, 1, 4 or 12 cycles late.

Heads are counts at their routers and carry no route, except the heads of the removal runs and of the flagged run. In the fault and join runs one head moves across one link, the held runs also move the head that waits for the held port, the removal runs move their head across two links, and the flagged run moves its head across one. A move allocates, sends and delivers the head in one cycle, so no flit is ever on a link or in an output register, and no head waits unsent after its allocation while its receiver moves on (see Heads and epochs). The model has no finite buffers. A drain held by a worm that waits for credits is a hold on the router's run, which ends when the head that the worm waits behind moves, when a named router drains, or as an outside event.

Lookahead words are kept on every port, because the usable masks toward a flagged neighbor follow its lookahead word. The lookahead word is the kept word of the route epoch when it qualifies (see Sideband), and otherwise the last word received since the link came up that showed stable labels, whatever its epoch. The neighbor's present word replaces it in every cycle in which that word shows stable labels and the first rule does not apply, which stands for its refresh. Heads move only on these ports:

- every port of (0,0,1) and (0,1,1) in the fault and join runs,
- the seam port of (0,0,0) in the held join run, the seam port of (0,0,1) in the two-link join run and the z+ port of (0,1,1) in the seven-ahead runs,
- the y+ port of (0,0,2) and the x+ port of (0,1,2) in the first removal run, and the x- port of (1,0,1) and the z- port of (0,0,1) in the second, on the path of the head,
- the x+ and y+ ports of (0,0,1) in the flagged run.

A head moves only on a port that has a lookahead word, and it carries that word's epoch. A candidate whose port has its ``alive`` bit clear in the router's own word of the route epoch counts as down. The active word keeps the ``alive`` bits its epoch was run with while the link is up. In the target word a neighbor counts as removed when its kept word of the target advertises removal, or when no word of the target is kept from it and the last word received advertises removal, whatever that word's epoch. A move is decided on the state left by the cycle before, which stands for the register through which the input ports see the mask. Candidates are judged in the cycle of the move, not in the cycles of the head's decode. A flagged neighbor with no kept word of the target counts as safe in the router's own labels, as any neighbor with no kept word of the target does. The usable masks toward it take the labels of its lookahead word, and its bits are clear in every subnetwork while it has none. A change of that word changes only the masks and clears no count. The model has no dead-end term and no separate hd bits of the last plane, so these masks stand for both. A change of the removal flag in the last word of a neighbor with no kept word clears the count only where it changes the own labels. A router that leaves a flagged neighbor out enters draining when its count reaches the diameter, and it runs only after a round has ended with every flagged port counted again.

The join runs start with every link between the z = 0 layer and the rest down, each part idle, and the z = 0 layer 8 or 9 epochs after or before the rest. The one event brings back the link from (0,0,0) to (0,0,1), seen 0 or 1 cycle late at the far end. These runs check that epochs never go backward, that no old-epoch route is honored after a run, that every router runs one epoch within 200 cycles of the last event, and that its labels then equal the PN fixpoint of the joined mesh. Because the parts number their epochs apart, the labels declared in between are not compared with a fixpoint. In one more join run, with the z = 0 layer 9 epochs after the rest, the link from (0,0,0) to (1,0,0) also fails once either of its ends labels an epoch seven ahead of its active one. This run holds a trigger at seven ahead and relabels on a changed word of the active epoch, and (0,0,0) is then left with the far seam neighbor as its only live one. Where that fault splits the mesh, the bound and the fixpoint apply within each part. Rings of three or more parts, joins over more than two links, joins while a part is still labeling, other faults during a join and a trigger in the winning part during a join are left out.

The two-link join run starts with the z = 0 layer cut off and idle two epochs behind the rest, except (0,0,0), which drains the layer's epoch seven after its active one. Its drain is held by a worm that it sent over (1,0,0) and the link from (1,0,0) to (1,0,1), and that waits at (0,0,1) behind a head for (0,0,0). The hold ends once that head has crossed the seam link into (0,0,0). The two events bring back the seam link from (0,0,0) to (0,0,1) and the link from (1,0,0) to (1,0,1), in either order and in any cycles, each seen 0 or 1 cycle late at the far end. The winning epoch is far for (0,0,0), so it sets ``behind`` and its neighbors leave it out as flagged. The head crosses on the stable words of the losing target, with that epoch, and (0,0,0) then drains, runs and joins. The run checks the properties of the join runs.

The seven-ahead runs start with (0,1,1) labeling an epoch seven after its active one from scratch while every other router runs the epoch before it, or the epoch five or six after it. A head at (0,1,1) waits for the z+ port, and an old-epoch head behind it holds the drain. The waiting head leaves once the z+ link has fallen and the port is in use again, and it enters the z+ neighbor with the epoch of the port's lookahead word. The two events are the fall of that link, in any cycle and seen 0, 1, 4 or 12 cycles late at the far end, and its rise, seen 0 or 1 cycle late. These runs check the same properties as the join runs, with the bound of 200 cycles. With the rest at the epoch six after the target, the fault and the link back up take the z+ neighbor to eight after that target, where (0,1,1) cannot step. Its z+ port then comes into use on the neighbor's stable far words, and the head carries the neighbor's own epoch across. The last join run is the first one, with the z = 0 layer 8 epochs after the rest, and a head at (0,0,0) that waits in the same way for the seam port. The seam trigger puts the winning epoch exactly eight after the losing target there, so the losing router must step before it can drain. In these runs the labels are compared with the fixpoint only once every router has settled.

The flagged run starts with (1,0,1) and (0,1,1) draining an epoch seven after their active one with their drains held, while every other router has run that epoch. The two events, in either order, are the rise of the link from (0,0,1) to (0,0,2), seen 0 or 1 cycle late at the far end, and the end of both holds. The rise starts an epoch that is far for both held routers, so (0,0,1) and their other neighbors leave them out as flagged. In any cycle a head for (1,1,1), routed from the word of (0,0,1) of the epoch before its active one, reaches (0,0,1). The model has no route computation, and the head is routed by the one decision that can fail. At (0,0,1) it is re-routed in draining or idle from the router's own word of the route epoch, in the xy+ subnetwork, and again in every such cycle while its candidate is down. It is offered x+ when that ``usable`` bit is set, y+ when only the y+ bit is set, because (0,1,1) has no escape in that network (Route function, step 6), and with neither it is sunk. At (1,0,1) or (0,1,1) the destination is one hop away over a live link, so that route cannot fail, and the head is counted there as arrived. The run checks the properties of the join runs and that the head is not sunk while (1,1,1) is reachable over live links.

The first removal run starts with (1,1,2) draining an epoch seven after its active one, with its removal command set and its drain held, while every other router has run that epoch with (1,1,2) removed. No label of the mesh depends on (1,1,2), so its catching up starts no relabel. The two events, in either order, are the fall of the link from (0,0,1) to (1,0,1), seen 0, 1, 4 or 12 cycles late at the far end, and the end of the hold. The fall starts an epoch that is far for (1,1,2), which then sets ``behind``, and its neighbor (0,1,2) leaves it out of its rounds. A head for (1,1,2), routed before the removal from a word of (0,1,2) that showed it alive, waits at (0,0,2) and is sent to (0,1,2) in any cycle in which that port can be used. At (0,1,2) the head is re-routed by the rules of Heads and epochs and is dropped once a re-route no longer names (1,1,2).

The second removal run is the first join run with (0,0,0) removed, its removal complete in the z = 0 layer before the link to (0,0,1) comes up. (0,0,0) loses the join, leaves (0,0,1) out as far and runs its own epochs, and between them its idle word has ``behind`` clear and an epoch older than the target of (0,0,1). In any cycle in which the lookahead word of (1,0,1) for (0,0,1) shows (0,0,0) alive, (1,0,1) can route one head for (0,0,0) over (0,0,1). Both removal runs check the properties of the join runs and that no head enters the removed node and no neighbor's word of the route epoch shows it alive once its removal is complete.

The model takes a removal as complete in the first cycle in which the node is idle in an epoch started while the command was set, holds no trigger and no head, sees every link in its present state, and has received from every live neighbor a word of its active epoch sent in idle, that is with a ``settled`` count of at least 1. It leaves out ``toward``, the output ports, the eject queues and the records, because no flit is ever on a link in the model, and it counts a word in the cycle it is received rather than two cycles later. The fault run checks the same property for removals of (0,0,1) and (0,1,1), but each of them holds a head at the start and the run moves only one head, so no head can enter a removed node there after it is empty.

The flagged relabel run starts with (0,0,0) draining an epoch six after its active one, with its drain held until (1,0,0) drains, because a worm of (0,0,0) waits behind a head at (1,0,0) that needs a re-route. The rest has run that epoch. The z+ link of (0,0,0) falls, seen 0, 1, 4 or 12 cycles late, which starts an epoch in which (0,0,0) is unsafe in zy+, and (0,0,0) drains it, seven ahead. In any later cycle the z+ link of (1,0,0) falls, which starts an epoch that is far for (0,0,0), so (1,0,0) leaves it out as flagged. While (1,0,0) labels, its lookahead word for (0,0,0) is the kept word of its active epoch, with (0,0,0) safe. In draining it is the last stable word, of the epoch (0,0,0) drains, with (0,0,0) unsafe in zy+. The word changes on each change of phase, and only the masks toward (0,0,0) follow it, so (1,0,0) drains and runs, and then (0,0,0) runs. The run checks the properties of the join runs.

We kept this run from an earlier rule, in which a change in the labels or the removal flag of a flagged neighbor's lookahead word cleared the count and the round. Under that rule the run fails the settle bound (310 states). Each entry of (1,0,0) into draining changes the word, the change clears the count, the router labels again and the word changes back, though its own labels never change. (1,0,0) never stays in draining, so (0,0,0) never runs, and the bound fails 200 cycles after the second fall.

The pipeline model reads the labels and the kept words in one stage and writes them in the next, with no stall. The write stage is bypassed to the read stage for every scalar, for each kept entry being written and for the bank clear. It checks that no word or label update is lost or applied to the wrong epoch.

Reset
=====

While ``rst_ni`` is low the router drives no flit, credit or sideband valid and ``inject_ready_o`` is low. Buffered packets are lost, and no router can report them. The neighbors' link controllers see the link drop and handle it as a link down. After reset the router sends credit-init on every port whose link is up and joins the epoch of its neighbors (see After reset). Its local port takes no head until the router has run that epoch. Only this router's state is reset. Its neighbors see a link down and later a link up on the links to it, and each starts an epoch for each change.

The NI must see ``rst_ni``. A reset ends every packet at the local port: after it the NI starts each injection channel with a head and drops the rest of a packet it was injecting, and a packet it was receiving ends without its tail and is lost.

Registers
=========

The registers sit on a 32-bit APB port with 12 address bits. Every transfer completes in its access phase (``pready`` is high, no wait states) and ``pstrb`` is ignored. A read returns the register as it stands at the start of the access phase. A write takes effect at the end of the access phase, so the next transfer sees it. ``prdata`` is zero outside the access phase of a read.

An address is mapped only when it is one of the offsets below for the build, so an unaligned address is unmapped. An access to an unmapped address completes with ``pslverr`` high, changes nothing and returns zero. Writes to read-only registers and fields are ignored, a read of ``RECORD_POP`` returns zero, and bits not listed read as zero. None of these raises ``pslverr``.

===========  =================  ======  ===========  ==============================================================
offset       name               access  reset        content
===========  =================  ======  ===========  ==============================================================
0x000        ``ID``             RO      0x5352_0001  block identity
0x004        ``BUILD``          RO      build        bits 3:0 ``NumDims``, 11:4 ``BufDepth``
0x008        ``STRAPS``         RO      pins         bits 15:0 ``node_i``, 31:16 ``extent_i``
0x00C        ``LINK``           RO      pins         bit ``port - 1``: ``link_up_i``
0x010        ``EPOCH``          RO      controller   epoch state (table below)
0x014        ``LABEL``          RO      controller   own active label of subnetwork ``s`` in bits ``2s+1:2s`` (0 safe, 1 unsafe, 2 faulty)
0x018        ``OVERRIDE``       RW      0            bit ``port - 1``: the neighbor on that port is faulty
0x01C        ``REMOVAL``        RW      0            bit 0 node-removal command, bit 1 removal complete (read-only)
0x020        ``RECORD_COUNT``   RO      0            records in the queue, 0 to ``RecordDepth``
0x024        ``RECORD_LOST``    RO      0            records dropped on overflow, 32-bit count saturating at 0xFFFF_FFFF
0x028        ``RECORD_LOW``     RO      0            front record bits 15:0 ``dst``, 31:16 ``src``
0x02C        ``RECORD_HIGH``    RO      0            front record kind, port, VC, epoch and tag (table below)
0x030        ``RECORD_POP``     WO      none         a write of any value removes the front record
0x040        ``IRQ_STATUS``     W1C     0            interrupt status, bits 3:0 (table below)
0x044        ``IRQ_ENABLE``     RW      0            bit ``i`` enables ``IRQ_STATUS`` bit ``i``, bits 3:0
0x100+8p     ``FLIT_IN[p]``     RO      0            flits received on network port ``p``, wrapping 32-bit count
0x104+8p     ``FLIT_OUT[p]``    RO      0            flits sent on network port ``p``, wrapping 32-bit count
0x200+4p     ``ERRORS[p]``      RO      0            packet records of port ``p``, wrapping 32-bit count
===========  =================  ======  ===========  ==============================================================

``p`` is the port number. It runs from 1 to N for the flit counters, so offsets 0x100 and 0x104 are unmapped, and from 0 to N for ``ERRORS``. The 3D build therefore maps 0x108 to 0x134 and 0x200 to 0x218, and the 4D build 0x108 to 0x144 and 0x200 to 0x220. ``LABEL`` holds 4 subnetworks in 3D and 6 in 4D, numbered as in Planes, networks and VCs. ``EPOCH`` and ``LABEL`` show the reconfiguration controller's state and have no reset value of their own.

``EPOCH`` fields:

=====  ==================  ============================================
bits   field               meaning
=====  ==================  ============================================
3:0    ``active``          epoch the router runs
7:4    ``target``          newest epoch started
11:8   ``route``           epoch carried by routes computed now
13:12  phase               0 idle, 1 labeling, 2 draining
16     ``epoch_change_o``  the output pin
=====  ==================  ============================================

``RECORD_HIGH`` fields, with the record fields of Fault records:

=====  =========  =================================================================
bits   field      meaning
=====  =========  =================================================================
15:0   ``tag``    NI packet tag
19:16  ``epoch``  epoch of the record
21:20  ``vc``     ``{class, vc}``
25:22  ``port``   port number
28:26  kind       0 routing failure, 1 cut, 2 unconfirmed, 3 truncation, 4 epoch change
31     valid      the queue holds a record
=====  =========  =================================================================

``RECORD_LOW`` and ``RECORD_HIGH`` read zero while the queue is empty.

``IRQ_STATUS`` bits:

===  ============  ==============================================
bit  name          set when
===  ============  ==============================================
0    ``EPOCH``     the router runs a new epoch
1    ``RECORD``    a record enters the queue
2    ``OVERFLOW``  a record is dropped because the queue is full
3    ``REMOVED``   ``REMOVAL`` bit 1 rises
===  ============  ==============================================

Fault control
-------------

Software marks a neighbor faulty by setting its ``OVERRIDE`` bit. A write that changes the value is a local trigger (see Epoch phases), and the labels of the epoch it starts treat the marked neighbors as faulty. A write of the value already held is no trigger.

Setting ``REMOVAL`` bit 0 starts the node removal (see Node removal). Bit 1 reads one from the time the removal is complete until the command is cleared, and it falls together with bit 0, so the transfer after a clear reads both as zero. A write of the command value already held changes nothing. A change of the command before the router has an epoch, as in the first cycle after reset, is no trigger, and the epoch the router joins is started with it.

Records and counters
--------------------

Software drains the record queue by reading ``RECORD_HIGH``, then ``RECORD_LOW`` when the valid bit is set, and then writing ``RECORD_POP``. A record stays at the front until it is popped, so the two reads describe the same record. ``RECORD_HIGH`` must be read first because a record can enter an empty queue between the two reads.

``ERRORS[p]`` counts the packet records (kinds 0 to 3) whose port is ``p``, both those that enter the queue and those dropped on overflow. We leave epoch-change records out because they report no fault. ``FLIT_IN[p]`` counts the cycles in which ``flit_i`` of port ``p`` is valid while its ``link_up_i`` is high, and ``FLIT_OUT[p]`` the flits sent on the port (see Link contract).

Interrupt
---------

``irq_o`` is driven from a register. It is high in cycle ``t + 1`` exactly when some bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE`` in cycle ``t``. A status bit is set from the cycle after its event and stays set until software writes one to it. ``IRQ_ENABLE`` resets to zero, so ``irq_o`` stays low until software enables a source.

Bus reset
---------

While ``rst_ni`` is low, ``pready``, ``pslverr`` and ``prdata`` are low and no transfer is accepted. Every register takes its reset value. A transfer whose access phase is the first cycle after reset completes normally.

Events in the same cycle
------------------------

Where two events meet on one register or field in the same cycle:

- A counter read returns the value before the increment of that cycle, and the increment is kept.
- An ``IRQ_STATUS`` write of one to a bit and a new event for that bit leave the bit set.
- A ``RECORD_POP`` write reaches the reconfiguration controller in the cycle after its access phase. There a pop and a record entering the queue in the same cycle both take effect. When the queue was empty, the entering record stays. When the queue was full, the pop makes room first, so the record offered in that cycle is not dropped. A pop of an empty queue has no effect.
- The result of a ``RECORD_POP`` write is seen by the next transfer in ``RECORD_COUNT``, ``RECORD_LOW`` and ``RECORD_HIGH``.
- An ``OVERRIDE`` write that changes the value during labeling or draining starts epoch ``target + 1`` from scratch, as any local trigger does, and its labels use the new value.

Register block
--------------

Inside the router, ``sr_regs`` drives ``sr_ctrl_cmd_t`` to the label engine and the reconfiguration controller and takes ``sr_ctrl_status_t`` from the controller. Every command field comes from a register.

=======================  ==========================================================================
command field            value
=======================  ==========================================================================
``fault_override``       ``OVERRIDE``, bit ``n`` for port ``n + 1``, zero above the build's ports
``override_write``       high for one cycle after the access phase of a write that changes ``OVERRIDE``, with the new value on ``fault_override``
``removal``              ``REMOVAL`` bit 0
``record_pop``           high for one cycle after the access phase of every ``RECORD_POP`` write
=======================  ==========================================================================

================================================  ==========================================================================
status field                                      use
================================================  ==========================================================================
``epoch``, ``epoch_change``, ``label``            ``EPOCH`` and ``LABEL``
``removal_done``                                  ``REMOVAL`` bit 1, its rise sets ``REMOVED``
``record_valid``, ``record``, ``record_count``    ``RECORD_HIGH``, ``RECORD_LOW`` and ``RECORD_COUNT``
``epoch_run``                                     one-cycle pulse, sets ``EPOCH``
``record_push``                                   one-cycle pulse, sets ``RECORD``
``record_drop``                                   one-cycle pulse, sets ``OVERFLOW`` and counts in ``RECORD_LOST``
``event_port``, ``event_kind``                    port and kind of the record pushed or dropped, counted in ``ERRORS``
================================================  ==========================================================================

``record_push`` and ``record_drop`` are never high in the same cycle, because a record is dropped only while the queue is full and then none enters. The controller shows a pop in its record fields from the cycle after the ``record_pop`` pulse.
