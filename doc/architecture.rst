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

=======================  ====================  ========  ============================================
Unit                     Modules               Folder    Function
=======================  ====================  ========  ============================================
TX slot packer           jj_tx_packer,         rtl/tx    Descriptor parse, banked slot FIFO from
                         jj_tx_packer_parse,             16-slot beats to 15-slot flits, packet start
                         jj_tx_slot_fifo,                queue, credit gate, flit close rule, flit
                         jj_tx_slot_banks,               assembly
                         jj_tx_slot_rotate,
                         jj_tx_packer_gate
Credit manager           jj_credit_mgr         rtl/tx    Limit, consumed, held and returned counts
                                                         per class, initial grant
Flit builder             jj_flit_builder,      rtl/tx    New or replay select, three-stage CRC, RS
                         jj_span_select,                 encoder
                         jj_crc_pipe,
                         jj_crc_slice,
                         jj_rs_enc
Message scheduler        jj_msg_sched          rtl/tx    ACK and MSG for every wire flit
Replay and retry         jj_replay_buf,        rtl/tx    Sequence numbers, window, ACK and RETRY
                         jj_retry_ctrl                   processing, replay banks, selective queue,
                                                         go-back walk
Lane transmit            jj_lane_tx,           rtl/tx    Flit FIFO, late stamp, null flits, striping,
                         jj_lane_fifo                    scramblers, training words
Lane receive             jj_lane_rx,           rtl/rx    Bit alignment per lane, deskew,
                         jj_lane_align,                  descrambling, destriping
                         jj_lane_deskew
FEC decoder              jj_fec_dec            rtl/rx    Clean-null check, syndromes, single symbol
                                                         correction per codeword
RX checker               jj_rx_check           rtl/rx    CRC check, sequence check, hole tracker,
                                                         retry requests, header dispatch
Reorder buffer           jj_reorder_buf,       rtl/rx    Store by sequence, in-order release, ACK,
                         jj_reorder_half,                descriptor parse into RX stream beats
                         jj_reorder_queue,
                         jj_reorder_slice,
                         jj_rx_unpack
Power and link manager   jj_power_mgr,         rtl/ctrl  Link states, training, width and idle
                         jj_ctl_arb,                     handshakes, retrain, lane enables and
                         jj_width_ctl,                   datapath sleep
                         jj_idle_ctl,
                         jj_train_ctl
Registers and counters   jj_regs,              rtl/ctrl  APB slave and clock crossing, registers,
                         jj_apb_cdc                      counters, interrupts
Top level                jj_dll                rtl/top   Flat ports, unit wiring, reset synchronizers
=======================  ====================  ========  ============================================

The shared definitions are the package ``jj_pkg`` (flit geometry, header and message fields, descriptor, training word, scrambler, CRC, GF(2^8) and late-stamp functions) and the generated packages ``jj_tables_pkg`` (CRC and RS constant tables) and ``jj_regs_pkg`` (register addresses and fields). The register package and the software header are generated from one register table, and ``make regs`` fails when either is out of date. The wrappers ``jj_sram_sp``, ``jj_clock_gate``, ``jj_sync`` and ``jj_reset_sync`` hide the RAM macros, clock gates and synchronizers.

3 Pipelines
===========

3.1 Transmit
------------

The transmit stages are listed in the table below, with the cycles that each adds to the latency from an accepted TX beat to its lane word at x16. The total is 10 cycles, or 11 when the PHY skips a strobe, against the limit of 12.

===============  =================================================  ======
Unit             Stage                                              Cycles
===============  =================================================  ======
Packer           Stream input register                              1
Packer           Descriptor parse, slot FIFO write                  1
Packer           Commit register, start queue write                 1
Packer           Credit gate, close rule, payload output register   1
Flit builder     New or replay select, sequence number, replay      1
                 write
Flit builder     CRC, three stages                                  3
Flit builder     RS encoder                                         1
Lane transmit    Lane FIFO, passed through when empty               0
Lane transmit    Late stamp, striping, scrambling, PHY register     1
Lane transmit    Wait for the strobe, at most                       1
Total                                                               11
===============  =================================================  ======

The packer's slot FIFO holds 64 slots in 16 banks of 4 rows, and slot n of the stream is placed in bank n mod 16. The banks are held in two groups of eight (``jj_tx_slot_banks``), which layout places in runs of their own, and the FIFO keeps the tail and the row of each bank for the write and the read. A rotator turns each beat so that its first kept slot meets the bank of the tail, and a second rotator turns the 16 banks at the head into flit slot order. A beat is written to the FIFO in the cycle of its framing check, and the slots count only from the commit register one cycle later, so the check never gates the FIFO write. A faulty beat is never committed, and the packer accepts nothing more until the next link-down or core reset. The parser also queues the FIFO position, class and credits of every packet start at the commit. The credit gate therefore reads the first four starts from the front of that queue and never searches the slot FIFO, and the slot data is read only for the payload output register. The gate compares the starts against a registered budget per class (avail of the cycle before, less the consume of that cycle and of the current one), so a credit return is used one cycle after it shows on tx_credits.

The flit builder takes a flit in cycle T and presents it to lane transmit in cycle T+5, and its pipeline never stalls. The CRC engine (``jj_crc_pipe``) is cut along the span into two slices (``jj_crc_slice``) of 976 bits, and each slice holds the stage 1 segment parities and stage 2 group parities of its half and its half of the span registers. The engine itself keeps the stage valids and the stage 3 CRC register. The builder's source select register and the RX checker's payload register are cut at the same bit, so that layout can place each slice of either unit in a run of its own with the register that feeds it or that it feeds. It issues flits against a count of free entries in the lane FIFO, spending one when it takes a flit and regaining one when lane transmit pops, so a taken flit never waits inside the CRC pipeline. A flit taken in cycle T is popped in T+5 at the earliest, and its entry can be spent again in T+6. The FIFO must therefore hold one entry for every wire-flit slot that can fall in six cycles. At the widest width of a build, LANES lanes send a flit every 16/LANES strobes, which gives a depth of 6 × LANES / 16 rounded up (``lane_fifo_depth`` in ``jj_pkg``). The depths are listed in the table below. Each is the fewest entries that let the builder fill every wire-flit slot at a strobe in every cycle, and a narrower width needs fewer.

=====  ===================  ==================
LANES  Strobes per flit     Lane FIFO entries
=====  ===================  ==================
16     1                    6
8      2                    3
4      4                    2
=====  ===================  ==================

Each FIFO entry is written on its own gated clock and needs no load enable. A replay offer always wins the take over a new payload.

The builder computes CRC and parity with ACK and MSG at zero. Lane transmit takes one flit per wire-flit slot from its FIFO, or a null template when the FIFO is empty, writes the ACK and MSG supplied by the message scheduler and corrects CRC and parity by XOR with fixed linear functions of those 21 header bits. Every header is therefore finished in wire order, and null flits never use the large engines.

3.2 Receive
-----------

The receive stages are listed in the table below, with the cycles that each adds to the latency from the last lane word of a flit to its RX beat at x16 with no skew and no sequence missing. The total is 13 cycles against the limit of 16.

===============  =================================================  ======
Unit             Stage                                              Cycles
===============  =================================================  ======
Lane receive     PHY input register                                 1
Lane receive     Bit rotation                                       1
Lane receive     Deskew delay lines                                 1
Lane receive     Descrambling, framing, destriping                  1
FEC decoder      Clean-null check, syndromes                        1
FEC decoder      Locate and correct                                 1
RX checker       CRC check, three stages                            3
RX checker       Sequence check, hole tracker                       1
Reorder buffer   Bypass to the RX unpacker                          0
RX unpacker      Flit register                                      1
RX unpacker      Descriptor chain into slots                        1
RX unpacker      Stream output register                             1
Total                                                               13
===============  =================================================  ======

A lane with a bit offset adds the one word that the channel still owes, and skew adds the delay of the latest lane. The FEC decoder takes 2 cycles for every flit, clean nulls included. A clean null flit and an uncorrectable flit skip the CRC engine, and their headers follow a 3-cycle delay line, so the RX checker sees headers in arrival order. The RX checker presents a bypassed payload in the cycle of its sequence check, straight from its registered write.

3.3 Header loop
---------------

Trusted headers leave the RX checker one per flit, in arrival order, and update the transmit side with the delays listed in the table below.

=======================================================  ======
Path                                                     Cycles
=======================================================  ======
Trusted header to the ACK, RETRY and window update       1
Trusted CREDIT to tx_credits                             1
Release at the reorder buffer to the ACK in the stamp    2
Replay read issued to the flit offered to the builder    1
=======================================================  ======

The message scheduler recomputes the MSG every cycle from the state of the cycle before, so the MSG never depends on the take by lane transmit. The hole timer starts when the RX checker loads a request into its request register, which holds one request until the scheduler stamps it.

3.4 Lane receive
----------------

Each lane has a bit aligner. It holds the two latest PHY words as a 256-bit window and tests one rotation of that window per valid word for a training word that carries the lane number. Two hits in a row at one rotation make it the lane's rotation, and the search goes on testing the other rotations, so a lane whose bit offset moves realigns on its next training. The search and the data path each use one 128-bit funnel shifter, built with the largest step first so that every stage is only as wide as the later stages need.

The deskew stage decodes training words on the rotated lanes and delays each lane by its WCOUNT less the reference count of the output, in a shift register of 8 words per lane. A lane that is later than every deskewed lane holds the output until its delay reaches zero, and no word is lost. The opposite case arises when the latest lane leaves, as in a narrowing. While every deskewed lane is delayed by at least one word, a cycle without a PHY word still sends the next stored word and every delay drops by one. The delays therefore shrink to what the remaining lanes need, again without losing a word. At 64 GT/s the PHY skips one cycle in 16, so a shrink of 8 words takes at most 128 cycles. After it the RX latency includes only the skew of the remaining lanes.

The descrambler, framing and destriping follow. The framing counts words per flit at the width in force, and the width is taken from rx_width at every training word on lane 0 and from rx_width_next at the switch flit.

A trusted header reaches the peer interface a fixed 6 cycles (``PEER_LATENCY``) after its flit leaves lane receive, 2 in the FEC decoder, 3 in the CRC engine and 1 at the sequence check. Lane receive registers every trusted WIDTH_SWITCH header once more, subtracts the flit ends framed in the 7 cycles since the flit that carried it and loads the number of flit ends still to come before the switch flit. It acts only while rx_switch_arm is high, and a header that arrives too late to place the switch leaves the count alone. At x16 with a PHY word in every cycle, a header with countdown 9 or above still places the switch, so 23 of the 31 countdown headers are usable. The table below lists the switch outputs towards the power manager.

===================  =============================================================
Signal               Cycle
===================  =============================================================
rx_switch_placed     High from the cycle after a header places the switch to the
                     cycle after the arm falls. The power manager then stops
                     watching the leaving lanes of a narrowing for a lost lane.
rx_switch            The cycle in which the last flit at the old width is presented
                     on the flit output (valid or dropped). The framing takes the
                     first word of the switch flit at rx_width_next from this cycle
                     on. It is pulsed once per change.
rx_switch_seq_valid  One cycle, with rx_switch_seq set to the SEQ of the first
                     trusted header on the peer interface from 6 cycles after the
                     switch flit leaves lane receive. That header belongs to the
                     switch flit or, if that flit failed, to the first trusted flit
                     after it.
===================  =============================================================

While the count runs, lane receive holds the lane-up of every leaving lane of a narrowing high, because the far transmitter disables those lanes at the switch flit and their last words at the old width can still be in the deskew lines. The hold ends with the last flit at the old width, and the deskew then drains as described above.

Lane receive sees phy_rx_lane_up already masked by phy_rx_lane_en. Its internal lane-up stays high for 9 valid words after that input falls, which carries the words taken before the fall out of the deepest deskew line. Each word carries a live mark through the window, rotation and deskew registers, and a word taken from the fall on is never ready, so no flit is built from it. The lane-up then falls for at least one cycle, which clears the alignment, even if the input has risen again. The lane clock starts one cycle after the lane-up rises, so the first word after a rise is not taken into the window and is marked dead. The search tests only a window whose two words are both live, and a dead word ends a run of hits, because the window still holds the words from before the fall and would otherwise be tested twice at the rotation where the search stopped.

The per-lane datapath registers run from three gated copies of the core clock (``jj_clock_gate``), each with a registered enable, as listed in the table below. A lane whose internal lane-up is low holds all of them still.

===========  =========================================  ==========================================
Clock        Enable register                            Registers
===========  =========================================  ==========================================
Lane         Internal lane-up one cycle late, set       PHY input window, deskew output register,
             during reset so the gated registers take   descrambler
             their reset
Rotation     phy_rx_valid and internal lane-up one      Rotated word
             cycle late
Line         The rotation enable one cycle late         Deskew shift register
===========  =========================================  ==========================================

Because the rotation and line clocks run only for a valid word, those registers need no load enable.

3.5 Transmit width switch
-------------------------

The power manager grants a width change by raising tx_switch_arm with the new width on tx_width_next. Lane transmit and the message scheduler then place the countdown and the switch flit without losing a flit slot, and the power manager completes the change when lane transmit reports the switch flit. The signals are listed in the table below.

==================  ================  ==============================================
Signal              Driver            Meaning
==================  ================  ==============================================
tx_switch_arm       Power manager     Level from the grant until tx_switch. A fall
                                      before the switch flit abandons the change.
tx_width_next       Power manager     Granted width
stamp.aligned       Lane transmit     The flit taken in this cycle starts at a word
                                      slot whose wire-word count is a multiple of 8
stamp.switch_flit   Scheduler         The flit stamped at the next take is the
                                      switch flit
ctl.countdown       Scheduler         From the cycle after the take that starts
                                      the countdown up to the take of the switch
                                      flit
tx_switch           Lane transmit     High for one cycle, the cycle after the take
                                      of the switch flit
tx_switch_seq       Lane transmit     SEQ field of the switch flit, data or null,
                                      valid with tx_switch and held until the next
                                      switch
==================  ================  ==============================================

Flits start at a sequence boundary and follow each other without a gap, so a flit of L word slots always starts at a wire-word count that is a multiple of L, and every 32nd flit after an aligned one is aligned again. The scheduler takes tx_switch_arm directly and starts the countdown after the first aligned take while it is high, so the header with count 31 goes on the next flit and the switch flit is the 32nd flit after the aligned one. The wait for an aligned take is at most 7 flits at x16, 3 at x8, 1 at x4 and none at x2. Each take in the countdown consumes one count, and one header may carry a RETRY in its place. After the take of count 1 the scheduler holds stamp.switch_flit until the next take, and it starts no second countdown until the arm has fallen.

Lane transmit stripes the flit taken with stamp.switch_flit at tx_width_next and keeps that width in its own register until the flits stop. At the same boundary it ends the training of the lanes below the new width, so their scramblers send the switch flit from the seed. The leaving lanes send their scrambler masks until the power manager disables them. The power manager must show the new width on tx_width before the next sequence boundary, 8 word slots after the start of the switch flit, and lane transmit asserts this there.

Before a widening is requested, its returning lanes train beside the flits. Lane transmit marks a lane in tx_trained from the cycle in which the RESEED word of a whole training sequence reaches phy_tx_data, and the mark clears with the lane's enable or training request. The power manager requests the first WIDTH_REQ from the message scheduler only once every returning lane is marked, so the flit that carries it is built after that word. At each sequence start the power manager registers the enabled lanes that it asks to train, and it keeps them enabled up to the strobe of the next sequence start, so a lane whose widening is dropped, or that trains when LINK_EN is written to 0, is disabled only after the PHY has taken its RESEED word.

A fall of tx_switch_arm before the switch flit clears the count and stamp.switch_flit in the same cycle, so only a header already loaded can still carry WIDTH_SWITCH. The width in force stays the old one, and the flits stop at the next sequence boundary once the retrain or link-down withdraws tx_flits. The power manager keeps every retrain trigger that arises while ctl.countdown is high in a held flag and leaves the state machine in ACTIVE, so the arm falls early only on a link-down or on a retrain that arose before the countdown started. The held retrain takes effect in the cycle after the take of the switch flit, when tx_switch also completes the change. The receive side of an end that starts a retrain keeps rx_switch_arm until a far training word of that retrain reaches lane 0, because the far end may still send a switch flit at the new width before it trains.

The switch takes no flit slot, so under full load the TX stream stalls no longer than it does in steady state at the narrower width. At x2 a flit leaves every 8 word slots, and the lane FIFO and the builder credits pass that rate back to the packer. The packer accepts a 16-slot beat whenever its slot FIFO has room, and each flit frees 15 slots, so the longest run without an accepted beat is two flit times at x2, about 17 cycles at 15 strobes in 16. A narrowing first fills the lane FIFO while the stream keeps running. A change back to x16 drains the FIFO at one flit per word slot through the unchanged fall-through path, so the TX latency returns to its x16 figure.

4 Memories
==========

Both buffers store the 240-byte payload of a flit in one 1,920-bit row of a ``jj_sram_sp`` bank. The wrapper is single-port without a write mask, like the ``fakeram7_64x256`` macro of the ASAP7 PDK, returns read data one cycle after the access, and adds a sleep input. Each bank has an access enable for reads and writes and its own sleep input, and the model in the wrapper returns unknown data after sleep to catch a read of lost contents. The reorder banks are split into 256-bit slices (seven of 256 bits and one of 128), one per macro. The replay banks are one slice of 1,920 bits, and the counts below assume that they map onto 8 macros per bank like the reorder banks.

The replay buffer has DEPTH/64 banks of 64 rows. Bank b holds the sequence numbers whose value modulo DEPTH lies in 64b to 64b + 63, at row SEQ[5:0]. The retry controller owns the single port of every bank and makes at most one write and one read per cycle, never in the same bank. A replay read has priority, and a new flit waits while a read of its bank is wanted. The row of each bank follows such a read and otherwise the write slot, so the row does not wait for the take of the new flit. A bank stays awake in the next cycle while it holds a live entry (U to N-1), holds N or N+1, or holds the replay on offer, and it is written only after a cycle awake. After reset only bank 0 is awake, so new flits start in the second cycle after reset. At DEPTH 64 the single bank is always awake, and a lightly loaded link keeps one bank awake.

The reorder buffer cannot hold back its writes, so it is split by SEQ bit 0 into an even and an odd half, each addressed by SEQ[log2(DEPTH)-1:1] and built from banks of up to 64 rows. Each half takes one access per cycle, and a release read has the port of its half before any write. A release read takes the next flit and, from the other half, the one after it into an output queue of three payloads, when the queue has room for them. A flit read in cycle T returns in T+1 and can be released in T+2, so three entries are the fewest that keep one release per cycle, and in steady release each half is read in every other cycle. An arrival writes its half directly when the half is not read, has no skid entry to drain and its bank was awake in the cycle before. Otherwise it waits in the skid of its half, which holds four flits, and a half that is not read writes one skid entry to its bank per cycle. A release read of a flit that still waits in the skid takes it from the skid entry, which is then never written to its bank. The next flit in order goes straight to the output queue when the queue has room, with no SRAM write, and when the queue is empty and no read of the flits after it starts in the same cycle, it reaches the RX unpacker in that cycle (bypass).

The RX checker announces every data flit one cycle before its write on ``rob.next_valid`` and ``rob.next_seq``. The buffer uses the announcement in three ways, each registered so that the arrival reaches the bank enables without a select over every sequence. It looks up whether the flit is already stored. It marks a flit that will fill the hole at R while the flit after it is stored (``follow_q``), and in the arrival cycle the release reads then start at the flit after it. The filling flit enters the output queue and leaves in the next cycle, and the held flits follow one per cycle, as the Interface Specification, section 7.3, requires. These reads take the port from the announcement alone and count only if the arrival is taken, so a flit that fails its CRC check costs one cycle of port time. Finally the announcement opens the clock of the skid entry that would take the arrival, only when the arrival cannot go straight to the output queue.

In steady release a half has its port free in every other cycle, so its skid grows only while more than one arrival in two goes to that half. New flits and go-back walks carry consecutive sequence numbers and alternate between the halves. The excess therefore comes from selective replays, which fill the at most four tracked holes of the RX checker, from the step where one such stream gives way to another, and from an arrival to a bank that was asleep. Four replays of one half back to back add two entries, and the other sources one each. A half whose skid is full and which has an arrival announced is not read from its bank in that cycle, so a skid entry is written and nothing is dropped. The argument that this hold-off never arises from a conforming far end is read from the retry rules and is not proved. It is asserted in every run of the two-end testbench (``skid_never_blocks`` of ``jj_reorder_link_chk``), which also reports the largest skid occupancy of each half. At the unit's own ports any arrival order is possible, and the hold-off then bounds only progress, because one half has at most DEPTH/2 rows to fill.

Each half is an instance of ``jj_reorder_half``, which holds the banks of the half, its skid, the bank write selects and the select of the read return. The sequence state, the marks, the release reads and the bank sleep stay in ``jj_reorder_buf``. The output queue is split in the same way. Its head, fill and entry enables are in ``jj_reorder_queue``, and its entries are in two instances of ``jj_reorder_slice``, each holding 960 bits of every entry with the clock gates of those entries and the select of the output payload. Every slice has its own clock gate per entry, so that each half and each slice can be laid out on its own.

The sleep of every bank is decided one cycle ahead and held in a register. A bank is awake while it holds a flit, and from one cycle ahead for a data flit at the RX checker's sequence stage that will not go straight to the output queue, so in normal running the reorder banks sleep entirely.

The power manager's ``datapath_sleep`` puts every replay and reorder bank to sleep from the next cycle, and the banks drop their contents. This is safe because SLEEP is entered only with an empty replay buffer and nothing unreleased at the receiver, and the bound checkers assert that no bank holding a live entry, a skid entry or the offered replay is asleep. New flits wait while ``datapath_sleep`` is high. After it falls, each bank wakes as before and is accessed only after a full cycle awake.

The banks and macros are listed in the table below.

=====  ============  ============  ============  ============  ======
DEPTH  Replay banks  Replay        Reorder       Reorder       Total
                     macros        banks         macros        macros
=====  ============  ============  ============  ============  ======
64     1             8             2 (32 rows)   16            24
128    2             16            2             16            32
256    4             32            4             32            64
=====  ============  ============  ============  ============  ======

The other buffers are flip-flops, as listed in the table below.

===============  =============================================================
Unit             Storage
===============  =============================================================
Packer           Slot FIFO of 64 slots, start queue of 16 entries and one payload
                 output register
Lane transmit    Lane FIFO of 6, 3 or 2 flits at LANES 16, 8 or 4
Retry control    Selective queue of 8 sequence numbers
Lane receive     Deskew delay lines of 8 words per lane
RX checker       Hole table of 4 entries and one request register
Reorder buffer   Output queue of 3 payloads and a skid of 4 payloads per half
RX unpacker      Output register and one skid register
===============  =============================================================

5 Clocks, resets and enables
============================

The block has two clock domains. The core clock (533.33 MHz) runs every datapath unit, the power and link manager and the register file. The APB clock runs only the APB slave in ``jj_apb_cdc``, which passes each access to the core domain through a four-phase request and acknowledge handshake built on ``jj_sync``, with one access in flight. An access takes at least about 2 APB and 3 core cycles.

Each domain has its own active-low reset input, asserted asynchronously and released through ``jj_reset_sync``. The core reset is also synchronized into the APB domain, so the slave can fail accesses while the core is in reset. Every flop takes the released reset synchronously, control state is always reset, and wide datapath registers that a reset valid bit qualifies are not. A core reset alone takes the link down and makes APB accesses fail with PSLVERR. An APB reset alone leaves the link running. The interface specification gives the exact behavior of each.

The power and link manager drives a link_down level, high in DISABLED and TRAIN, to the packer, credit manager, replay buffer, RX checker, reorder buffer and unpacker, and a link_active level that lets the packer accept beats. The packer raises slots_held while it holds any slot taken from the TX stream, in its input register, its slot FIFO or its payload output register, for the idle entry of the manager. The message scheduler is held in reset while lane transmit sends no flits, except during the last training sequence, so it can load ACK and CREDIT before the first flit. The manager pulses the scheduler's CREDIT burst at the end of every training and the replay buffer's go-back at the end of a retrain. It counts a training sequence towards the 64 or 8 of a training only when the conditions of the training already held in the cycle before its first word, which is the cycle whose ALIGNED mark that word carries.

The power and link manager is split into the parts listed in the table below. The link state machine, the start of each training, the retrain triggers, the CONTROL request sources and the lane enables stay in ``jj_power_mgr``, which instantiates the other four. ``jj_train_ctl`` reads the trusted header interface and the receive fields of the lane control interface as flat inputs, and it returns its results through ``jj_train_if``. The other parts have flat ports. The training, health and CRC limits are compared with the next value of their timer or count and the result is registered, so no limit register reaches the link state machine in the same cycle.

============  ================================================================
Module        Function
============  ================================================================
jj_ctl_arb    CONTROL request register in front of the message scheduler, with
              an age matrix over eight request sources so that requests are
              stamped one at a time in the order they arose
jj_width_ctl  Load windows and target width, WIDTH_REQ and WIDTH_GRANT, the
              returning lanes of both directions, the switch arms towards lane
              transmit and lane receive, and the recorded switch sequence
              numbers
jj_idle_ctl   Quiet timer, IDLE_REQ, IDLE_ACK and IDLE_NAK, the drain before
              an idle message, the closing flits, the sleep condition and the
              wake events
jj_train_ctl  Training words of the far end, the far end's first flit, the
              count of whole training sequences and the short wake run, the
              far end fields, the training timer, the link health timer and
              the CRC failure window
============  ================================================================

An idle message is stamped only after 16 consecutive wire flits without data, counted from the moment new flits are held (``hold_new`` to the replay buffer). The builder pipeline and the lane FIFO can still hold a data flit at that moment, and the count covers both at every width. ``datapath_sleep`` is a register that is high exactly in SLEEP. It falls in the first cycle of WAKE, and the manager waits 8 cycles after that before it enables any lane or starts training, so the gated datapath clock and the SRAM banks are awake before the first training word can arrive. SLEEP is entered only after both lane conditions have held for 8 cycles in which no flit entered or left the builder, the receive pipeline or the reorder output, so no unit on the datapath clock stops with a flit inside it. A width switch is completed by lane transmit and lane receive, which pulse ``tx_switch`` and ``rx_switch`` when the switch flit is taken and when the destriper changes. The manager then takes the granted width and drops the leaving lanes, on the transmit side at the next strobe.

Power is controlled by explicit enables. Each stage of the transmit CRC and RS engines and of the receive FEC and CRC engines has its own enable, asserted only in a cycle in which that stage takes a flit that needs it, and its own clock gate (section 6). Each SRAM bank has an access enable and a sleep input, and each lane has transmit and receive enables towards the PHY. The power manager stops the datapath clock and puts every SRAM bank to sleep with ``datapath_sleep``. Every engine stage enable and bank access enable is counted by an activity counter in the registers, so the power figures can be measured over APB.

6 Clock gating
==============

Every clock gate is a ``jj_clock_gate`` instance. In simulation it is a latch and an AND gate. Synthesis and layout read a mapping in its place that instantiates the integrated clock gate cell of the PDK (``ICGx1_ASAP7_75t_R``), so the netlists hold no discrete latch, and the enable is timed by the cell's clock gating check (Juja-DLL Synthesis and Timing, section 2.1). Every gate enable comes from a register, so the gate sees a clean level from early in the cycle. The datapath gate sits at the root of the core clock tree, and the other gates sit below it or beside it inside their units.

The gates, the register groups that they feed and their enables are listed in the table below.

=============================  ===================================  ===================================
Gate                           Register group                       Enable
=============================  ===================================  ===================================
``jj_dll.u_datapath_gate``     Flit builder, replay buffer and its  ``datapath_open_q``, which is
                               banks, FEC decoder, RX checker,      ``!datapath_sleep`` of the cycle
                               reorder buffer and its banks         before, or the core reset
TX CRC stages 0, 1 and 2       CRC registers and replay mark        Select valid, CRC valid of stage 0,
(``u_crc_pipe.g_stage_gate``)                                       CRC valid of stage 1
TX CRC slice stages 0, 1       Segment and group registers with     The same as the TX CRC stages
and 2, two slices              the span of the slice
(``u_crc_pipe.g_slice``)
TX RS (``u_rs_enc.u_gate``)    Span and parity registers            CRC valid of stage 2
FEC syndrome                   Flit and syndrome registers          ``rx.valid`` from lane receive
(``u_syndrome_gate``)
FEC correct                    Corrected flit register              ``syn_engine_q``, the syndrome
(``u_correct_gate``)                                                enable of the cycle before
RX CRC stages 0, 1 and 2       CRC registers and received CRC       ``dec.crc_take``, CRC valid of
(``u_crc_pipe.g_stage_gate``)                                       stage 0, CRC valid of stage 1
RX CRC slice stages 0, 1       Segment and group registers with     The same as the RX CRC stages
and 2, two slices              the span of the slice
(``u_crc_pipe.g_slice``)
Lane FIFO entry                Flit of the entry                    Entry at the write pointer and
(``u_fifo.g_entry``)                                                FIFO not full
Lane transmit, one per lane    Scrambler and output word            ``phy_tx_lane_en`` of the cycle
(``g_clock``)                                                       before, or the core reset
Lane receive, three per lane   Alignment window and lane state,     Lane up of the cycle before or the
(``u_lane_gate``,              rotation, deskew delay line          reset, a valid word of a lane that
``u_rotate_gate``,                                                  is up in the cycle before, the
``u_line_gate``)                                                    rotation enable of the cycle before
Reorder skid, one per entry    Index and payload of the skid        Skid entry free or draining, with
(``g_half[*].u_half.g_skid``)  entry                                an arrival of its half announced
Reorder queue entry, one per   Bits of the entry in the slice       Entry free
slice (``u_slice.g_entry``)
=============================  ===================================  ===================================

Each engine gate opens exactly in the cycles in which its stage enable is asserted, plus the cycles of a reset, and the stage registers carry no load enable of their own. The FEC syndrome gate is the one exception. It opens for every arriving flit, because the clean-null check needs the whole flit and is known only in the cycle of the load. The stage loads every flit that opens the gate, a clean null included, and only the correct stage reads it, after a flit that is not a clean null. A load enable from the clean-null check on its 2,080 flops missed setup by about 10 ps in layout (after global routing, at WC), so the stage has none. The FEC decoder registers ``dec.crc_take`` (neither clean null nor uncorrectable) for the RX CRC engine, so its first gate is exact.

The packer, credit manager, message scheduler, lane transmit, lane receive, RX unpacker, power manager and registers stay on the core clock. The packer must accept a beat and the credit manager must see credit releases in SLEEP, because both wake the link, and the RX unpacker can still hold beats for a stalled RX stream. Lane transmit and lane receive run the training at the wake.

The datapath clock stops one cycle after ``datapath_sleep`` rises, so every unit on it takes the sleep of its banks at its last edge, and it restarts one cycle after ``datapath_sleep`` falls. Its units keep their state while stopped. Their outputs to units on the core clock must be idle at that edge, so ``datapath_sleep`` must rise only when no flit is in the transmit or receive pipeline. The gate also opens while the core reset is asserted, because every flop resets synchronously and needs a clock edge.

Lane transmit runs the scrambler and the output word of each lane from a gated clock through ``jj_clock_gate``. The gate enable is a register that holds the lane's phy_tx_lane_en of the cycle before, so a lane clock runs from the second cycle of an enable to the first cycle after a disable. That last edge clears the output word, so a lane enabled again sends zero in its first one or two word slots and never repeats an old training word. A lane starts training only at a sequence boundary at which its clock runs, and its scrambler state is undefined from a disable until the RESEED word of its next training. Flits never start on a lane whose clock does not yet run, so the power manager starts a retrain of its own in IDLE_ENTRY with training, and without a RETRAIN flit, once the closing flits have stopped.

6.1 Scan
--------

The top-level input ``scan_en`` drives the test input of every clock gate, through a port of the same name on each unit that holds gates. While it is high every gate is open whatever its enable, so every register group of the table above is clocked in every cycle, including the datapath with its sleeping SRAM banks and the lanes that are disabled. Nothing else sees ``scan_en``. The enables, the activity counters, the bank sleep inputs and the lane enables towards the PHY keep their values. It is held low in functional operation, because a register behind an open gate loads whatever is at its input. In SLEEP no gated register holds a flit, so raising and lowering ``scan_en`` there leaves the link as it was. The block has no scan chains of its own. Its flops are ordinary flops, and scan insertion is left to the flow that integrates it.

7 Integration
=============

The top level ``jj_dll`` takes the parameters LANES (4, 8 or 16), DEPTH (64, 128 or 256) and CLASSES (1 to 4). The file lists in ``rtl/`` give the sources of a build, with the packages first. Both ends of a link must use the same LANES and CLASSES.

The flit-wide CRC engines dominate the logic, at roughly 60,000 two-input XOR gates each, so the area hardly shrinks with fewer lanes or a smaller DEPTH. The layout of the small build (4 lanes, 64 entries, 4 classes) is therefore run unit by unit, with each CRC engine cut into its two span slices, from the same configuration and timing constraints as the full build.
