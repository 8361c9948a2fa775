#######################
Juja-DLL Architecture
#######################

.. contents::
   :depth: 2
   :local:

1 Design
========

Juja-DLL is built as two independent pipelines, one per direction, that meet in a small amount of shared control state. The transmit pipeline turns TX stream beats into flits and lane words, and the receive pipeline turns lane words back into RX stream beats. The two meet where the receiver's trusted headers update the transmitter (acknowledgements, retry requests, credits and link messages) and where the receiver's own ACK, retry requests and credit returns are stamped into outgoing headers. A power and link manager owns the link state, and a register block gives software access over APB. The protocol seen at the ports is defined in the Juja-DLL Interface Specification, and this document describes how the block is organized for integration.

The block diagram below shows the units and the main paths between them.

::

   TX stream --> jj_tx_packer --> jj_flit_builder ----------> jj_lane_tx --> PHY transmit lanes
                   |      ^       (CRC x3, RS)     ^          (late stamp, null flits,
                   v      |                        |           striping, scrambling)
                 jj_credit_mgr     jj_retry_ctrl   |              ^
                       ^           jj_replay_buf --+          jj_msg_sched
                       |                 ^                    (ACK, MSG)
                       |                 |                        ^
                       +-----------------+----------------+-------+
                                                          |  trusted headers, local ACK and retry requests
   RX stream <-- jj_rx_unpack <-- jj_reorder_buf <-- jj_rx_check <-- jj_fec_dec <-- jj_lane_rx <-- PHY receive lanes
                                  (ACK)              (CRC, holes)    (correct)      (align, deskew)

   jj_power_mgr : link states, training, width, idle, retrain, lane and SRAM enables
   jj_regs      : APB slave, clock crossing, registers, counters, interrupts

All datapath units run on the core clock and move at most one flit per cycle. Units connect through SystemVerilog interfaces with modports, and the top level presents flat ports only.

2 Units
=======

The units and their modules are listed in the table below. Each unit has a bound checker module beside it that holds its concurrent assertions.

=======================  =================  ========  ============================================
Unit                     Modules            Folder    Function
=======================  =================  ========  ============================================
TX slot packer           jj_tx_packer       rtl/tx    Slot FIFO from 16-slot beats to 15-slot
                                                      flits, descriptor parse, credit gate, flit
                                                      close rule
Credit manager           jj_credit_mgr      rtl/tx    Limit, consumed, held and returned counts
                                                      per class, initial grant
Flit builder             jj_flit_builder,   rtl/tx    New or replay select, three-stage CRC, RS
                         jj_crc_pipe,                 encoder
                         jj_rs_enc
Message scheduler        jj_msg_sched       rtl/tx    ACK and MSG for every wire flit
Replay and retry         jj_replay_buf,     rtl/tx    Sequence numbers, window, ACK and RETRY
                         jj_retry_ctrl                processing, replay banks, selective queue,
                                                      go-back walk
Lane transmit            jj_lane_tx         rtl/tx    Flit FIFO, late stamp, null flits, striping,
                                                      scramblers, training words
Lane receive             jj_lane_rx,        rtl/rx    Bit alignment per lane, deskew,
                         jj_lane_align,               descrambling, destriping
                         jj_lane_deskew
FEC decoder              jj_fec_dec         rtl/rx    Clean-null check, syndromes, single symbol
                                                      correction per codeword
RX checker               jj_rx_check        rtl/rx    CRC check, sequence check, hole tracker,
                                                      retry requests, header dispatch
Reorder buffer           jj_reorder_buf,    rtl/rx    Store by sequence, in-order release, ACK,
                         jj_rx_unpack                 descriptor parse into RX stream beats
Power and link manager   jj_power_mgr       rtl/ctrl  Link states, training, width and idle
                                                      handshakes, retrain, lane and SRAM enables
Registers and counters   jj_regs            rtl/ctrl  APB slave, clock crossing, registers,
                                                      counters, interrupts
Top level                jj_dll             rtl/top   Flat ports, unit wiring, reset synchronizers
=======================  =================  ========  ============================================

The shared definitions are the package ``jj_pkg`` (flit geometry, header and message fields, descriptor, training word, scrambler, CRC, GF(2^8) and late-stamp functions) and the generated constant tables of ``jj_tables_pkg``. The wrappers ``jj_sram_sp``, ``jj_clock_gate``, ``jj_sync`` and ``jj_reset_sync`` hide the RAM macros, clock gates and synchronizers.

3 Pipelines
===========

3.1 Transmit
------------

The transmit stages are listed in the table below, with the cycles that each adds to the latency from an accepted TX beat to its lane word at x16. The limit is 12 cycles.

=================================================  ======
Stage                                              Cycles
=================================================  ======
Stream input register                              1
Slot FIFO, descriptor parse and credit gate        2
New or replay select, sequence number, replay      1
write
CRC, three stages                                  3
RS encoder                                         1
Lane FIFO, passed through when empty               0
Late stamp, striping, scrambling, output register  1
Wait for the strobe, at most                       1
Total                                              10
=================================================  ======

The flit builder computes CRC and parity with ACK and MSG at zero. Lane transmit takes one flit per wire-flit slot from its FIFO, or a null template when the FIFO is empty, writes the ACK and MSG supplied by the message scheduler and corrects CRC and parity by XOR with fixed linear functions of those 21 header bits. Every header is therefore finished in wire order, and null flits never use the large engines. The builder issues flits against a count of free lane FIFO entries, so a flit never stalls inside the CRC pipeline.

3.2 Receive
-----------

The receive stages are listed in the table below, with the cycles that each adds to the latency from a lane word to its RX beat at x16 with no sequence missing. The limit is 16 cycles.

=================================================  ======
Stage                                              Cycles
=================================================  ======
PHY input register                                 1
Bit rotation                                       1
Deskew FIFO, latest lane                           1
Descrambling, destriping, clean-null check         1
Syndromes                                          1
Locate and correct                                 1
CRC check, three stages                            3
Sequence check and reorder bypass                  1
Descriptor parse into slots                        2
Stream output register                             1
Total                                              13
=================================================  ======

A clean null flit skips the FEC and CRC engines and an uncorrectable flit skips the CRC engine. Their headers follow a delay line of the same length, so the RX checker sees headers in arrival order. A flit that arrives in order while the reorder buffer is empty and the stream is ready bypasses the buffer.

4 Memories
==========

Both buffers store the 240-byte payload of a flit in one 2,048-bit row built from eight ``fakeram7_64x256`` macros of the ASAP7 PDK side by side, behind ``jj_sram_sp``. The wrapper is single-port without a write mask, like the macro, and adds a sleep input. Each bank has an access enable for reads and writes and its own sleep input, and the model in the wrapper returns unknown data after sleep to catch a read of lost contents.

The replay buffer has DEPTH/64 banks of 64 entries, selected by the upper bits of the sequence number modulo DEPTH. A lightly loaded link therefore keeps one bank awake. The retry controller owns the single port and gives a replay read priority over a new-flit write in the same bank, which waits one cycle.

The reorder buffer cannot hold back its writes, so it is split by sequence bit 0 into an even and an odd half, and each half into banks of up to 64 rows. A release reads an even and odd pair in one cycle into an output queue of four flits, an arrival writes one half, and a write that meets a read in its half, or finds its bank asleep, waits one cycle in a one-entry skid. A cycle without a release can write to both halves. The macro counts are listed in the table below.

=====  ============  ============  ============  ============  ======
DEPTH  Replay banks  Replay        Reorder       Reorder       Total
                     macros        banks         macros        macros
=====  ============  ============  ============  ============  ======
64     1             8             2 (32 rows)   16            24
128    2             16            2             16            32
256    4             32            4             32            64
=====  ============  ============  ============  ============  ======

A bank with no live entry that is not about to be written is put to sleep, so in normal running the reorder buffer, which is bypassed, sleeps entirely.

5 Clocks, resets and enables
============================

The block has two clock domains. The core clock (533.33 MHz) runs every datapath unit, the power and link manager and the register file. The APB clock runs only the APB slave, which passes each access to the core domain through a request and acknowledge handshake built on ``jj_sync``.

Each domain has its own active-low reset input, asserted asynchronously and released through ``jj_reset_sync``. Every flop takes the released reset synchronously, control state is always reset, and wide datapath registers that a reset valid bit qualifies are not. A core reset alone takes the link down and makes APB accesses fail with PSLVERR. An APB reset alone leaves the link running. The interface specification gives the exact behavior of each.

Power is controlled by explicit enables. Each stage of the transmit CRC and RS engines and of the receive FEC and CRC engines has its own enable, asserted only in a cycle in which that stage takes a flit that needs it. Each SRAM bank has an access enable and a sleep input, and each lane has transmit and receive enables towards the PHY. Every engine stage enable and bank access enable is counted by an activity counter in the registers, so the power figures can be measured over APB.

6 Integration
=============

The top level ``jj_dll`` takes the parameters LANES (4, 8 or 16), DEPTH (64, 128 or 256) and CLASSES (1 to 4). The file lists in ``rtl/`` give the sources of a build, with the packages first. Both ends of a link must use the same LANES and CLASSES.

The flit-wide CRC engines dominate the logic, at roughly 60,000 two-input XOR gates each, so the area hardly shrinks with fewer lanes or a smaller DEPTH. The layout of the small build (4 lanes, 64 entries, 4 classes) is therefore run unit by unit, with each CRC engine as its own block, from the same configuration and timing constraints as the full build.
