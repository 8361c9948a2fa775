################################
Juja-DLL Interface Specification
################################

.. contents::
   :depth: 2
   :local:

1 Design
========

Juja-DLL is the link layer of one end of a point-to-point link between two dies. Two instances of the block, joined lane to lane through their PHYs, form the link. Each direction moves one 256-byte flit per core clock cycle at full width. A flit carries 240 bytes of transaction-layer payload in fifteen 16-byte slots, a 4-byte link header, a 64-bit CRC and 4 bytes of Reed-Solomon parity.

The transmit path packs packets from the TX stream into flits, keeps a copy of every data flit for replay, stamps the header of every wire flit, and stripes the flit over the active lanes with a per-lane scrambler. The receive path aligns and deskews the lanes, corrects one symbol in each of the two RS codewords of a flit, checks the CRC and the sequence number, holds flits behind a missing one and delivers packets in order on the RX stream. Lost flits are recovered by selective retransmission, with go-back-N as the fallback. Each direction picks its own width, and an idle link puts its lanes to PHY sleep.

This document defines everything that is visible at the ports, in the flits on the lanes and in the registers. A rule stated here binds both ends of a link, and every quantity is counted in core clock cycles unless stated otherwise.

The block is configured by the parameters in the table below.

=========  =======  ============  ==============================================
Parameter  Default  Range         Meaning
=========  =======  ============  ==============================================
LANES      16       4, 8, 16      Lanes of the PHY interface (widest width)
DEPTH      256      64, 128, 256  Entries of the replay buffer and of the
                                  reorder buffer
CLASSES    4        1 to 4        Credit classes
=========  =======  ============  ==============================================

Both ends of a link must be built with the same LANES and CLASSES. DEPTH may differ between the ends.

1.1 Terms
---------

The following terms are used throughout.

================  ==============================================================
Term              Meaning
================  ==============================================================
Wire flit         Any flit sent on the lanes, data or null, in wire order
Data flit         Flit with DATA = 1 and a payload taken from the TX stream
Null flit         Flit with DATA = 0 and an all-zero payload, sent when no data
                  flit is ready
Trusted header    Header of a flit that passed its CRC check, or of a clean null
                  flit (section 3.6)
Released          A data flit handed in sequence order from the reorder buffer
                  to the RX stream logic
d(a, b)           (a - b) mod 1024, the distance from sequence number b up to a
================  ==============================================================

2 Ports
=======

2.1 Port list
-------------

Every port except the APB signals belongs to the core clock domain. The clock, reset and scan ports are listed in the table below.

==========  ===  =====  ========================================================
Port        Dir  Width  Description
==========  ===  =====  ========================================================
core_clk    in   1      Core clock, 533.33 MHz nominal
core_rst_n  in   1      Core domain reset, active low, asserted asynchronously
                        and released through a synchronizer inside the block
apb_clk     in   1      APB clock, asynchronous to core_clk, at most 100 MHz
apb_rst_n   in   1      APB domain reset, active low, handled like core_rst_n
scan_en     in   1      Scan enable, held low in functional operation. While it
                        is high every clock gate of the block is open, as if
                        its enable were asserted, and nothing else changes
==========  ===  =====  ========================================================

The stage, bank and lane enables keep their values while scan_en is high, and so do the activity counters that count them. A register behind a gate does load in every cycle, so a flit held in such a register can be lost. In SLEEP no gated register holds a flit, and the link wakes as usual after scan_en has been high and low again.

The transaction-layer ports are listed in the table below. A slot is 128 bits, and byte j of slot s is bits [128s+8j+7:128s+8j] of the data vector.

=================  ===  ==========  ============================================
Port               Dir  Width       Description
=================  ===  ==========  ============================================
tx_tdata           in   2048        Slots 0 to 15 of the beat
tx_tkeep           in   16          Slot valid, contiguous from slot 0
tx_tsop            in   16          Slot holds the descriptor of a packet
tx_tvalid          in   1           Beat valid
tx_tready          out  1           Beat accepted when high with tx_tvalid
tx_credits         out  CLASSES*10  Available credits, class c at [10c+9:10c]
tx_wake            in   1           The transaction layer holds a packet that it
                                    cannot send for lack of credits
rx_tdata           out  2048        Slots 0 to 14 of a released flit
rx_tkeep           out  16          Slot valid, contiguous from slot 0, bit 15
                                    always low
rx_tsop            out  16          Slot starts a packet
rx_tclass          out  32          Class of slot s at [2s+1:2s], meaningful
                                    where rx_tsop[s] is high
rx_tabort          out  1           Beat ends a packet cut by a link-down, no
                                    slot valid
rx_tvalid          out  1           Beat valid
rx_tready          in   1           Beat accepted when high with rx_tvalid
rx_credit_release  in   CLASSES*7   Credits freed this cycle by the receiving
                                    transaction layer, class c at [7c+6:7c]
=================  ===  ==========  ============================================

The PHY ports are listed in the table below. Lane l occupies bits [128l+127:128l] of a data vector, and bit 0 of a lane word is sent first.

==============  ===  =========  ================================================
Port            Dir  Width      Description
==============  ===  =========  ================================================
phy_tx_data     out  LANES*128  Next word of every lane
phy_tx_strobe   in   1          The PHY takes one word of every enabled lane in
                                this cycle
phy_tx_lane_en  out  LANES      Lane active, and low puts the lane transmitter
                                in PHY sleep
phy_wake_req    out  1          Request the PHY to signal wake to the far end
phy_rx_data     in   LANES*128  Received word of every lane
phy_rx_valid    in   1          phy_rx_data holds one new word per lane
phy_rx_lane_en  out  LANES      Keep the lane receiver awake
phy_rx_lane_up  in   LANES      The lane receiver has signal lock
phy_wake_det    in   1          The far end has signalled wake
==============  ===  =========  ================================================

The register port and the interrupt are listed in the table below.

===========  ===  =====  =======================================================
Port         Dir  Width  Description
===========  ===  =====  =======================================================
apb_psel     in   1      APB select (apb_clk domain)
apb_penable  in   1      APB enable
apb_pwrite   in   1      APB write
apb_paddr    in   12     Byte address
apb_pwdata   in   32     Write data
apb_prdata   out  32     Read data
apb_pready   out  1      Access complete
apb_pslverr  out  1      Access failed
irq          out  1      Interrupt, active high level, core_clk domain
===========  ===  =====  =======================================================

2.2 TX stream
-------------

A beat is transferred at a rising edge of core_clk at which tx_tvalid and tx_tready are both high. The usual AXI4-Stream rules apply. Once tx_tvalid is high, the beat must stay unchanged until it is accepted, and tx_tready never waits for tx_tvalid.

The valid slots of successive beats form one slot stream in slot order. A beat holds 1 to 16 valid slots, contiguous from slot 0, and it may hold the end of one packet, whole packets and the start of another. tx_tsop must be high for exactly the slots that hold a descriptor (section 4.1). The tx_tdata and tx_tsop bits of slots that are not valid are ignored. A beat with tx_tkeep at zero is accepted and has no effect. The block uses the number of valid slots of a beat and does not check that they are contiguous, so any other tx_tkeep pattern gives undefined framing.

tx_tready is low in core reset, in the states DISABLED, TRAIN and INIT, after a fatal framing error, and while the packer has no room for a beat. It can be high in the states ACTIVE, IDLE_ENTRY, SLEEP, WAKE and RETRAIN, except in a retrain that began in INIT. A beat accepted while the link is idle or entering idle is held in the block and wakes the link.

tx_credits is a registered output. For class c it shows the credits that the far end has granted, less the credits of the packets that have passed the credit gate (section 4.4). It falls in the second cycle after a packet passes the gate and rises in the cycle after a trusted CREDIT message is processed. Packets that are accepted on the port but still wait in front of the gate are not yet subtracted, so a transaction layer that must never block the port subtracts them itself. A class shows zero from a link-down until its first CREDIT after link-up.

tx_wake is a level. While it is high the block makes no idle request, and an idle link wakes (section 9).

2.3 RX stream
-------------

The RX stream delivers one beat for each released data flit. Slot s of the beat is slot s of the flit payload (section 3.1), and rx_tkeep is high for the slots that hold packet data, which run contiguously from slot 0 up to the pad code or the end of the flit. rx_tsop[s] is high for a slot that holds a descriptor, and rx_tclass gives that packet's class there and is zero in every other slot. The descriptor bytes are delivered as part of the packet. A flit from a conforming transmitter always yields a beat with at least one valid slot, and a released flit whose slot 0 holds the pad code yields no beat. Null flits and the pad slots are never delivered, and the content of rx_tdata in slots that are not valid is undefined.

rx_tvalid stays high and the beat stays unchanged until rx_tready is high. rx_tready may be held low for any time. No data is lost while it is low, because the ACK does not advance and the far transmitter stops at its window (section 7).

When the link goes down (section 10.3), beats already formed from released flits are still delivered, and released flits not yet formed into beats are dropped. If the last delivered beat leaves a packet open, the block then sends one abort beat, with rx_tvalid and rx_tabort high and rx_tkeep and rx_tsop at zero, before any later beat. The transaction layer discards the partial packet. rx_tabort is low in every other beat. A core reset sends no abort beat.

2.4 Credit release
------------------

rx_credit_release gives, for each class, the credits that the receiving transaction layer frees in this cycle, from 0 to 64. The block adds them to the returned count of that class (section 4.4) in the same cycle. A release above the class's held count is a protocol error. The block then releases only the held count, drops the excess and sets the PROTOCOL interrupt.

2.5 PHY transmit
----------------

The block presents the next word of every enabled lane on phy_tx_data before the PHY asks for it. In a cycle with phy_tx_strobe high the PHY takes the word of every lane whose phy_tx_lane_en is high, and the block presents the following word in the next cycle. Without the strobe the words stay unchanged. At 64 GT/s the PHY asserts the strobe in 15 cycles of 16, but the block makes no assumption about the pattern. Each strobe cycle is one word slot on every lane. The PHY ignores the words of disabled lanes, and their value is not defined.

phy_tx_lane_en changes only in the cycle after a strobe, so a lane starts and stops on a word-slot boundary. A disabled lane transmits nothing, and the far PHY then drops its phy_rx_lane_up. phy_wake_req is a level that the block holds high throughout TRAIN and RETRAIN, and throughout WAKE when the end woke the link itself (sections 9.3, 10.2 and 12). The PHY signals it to the far end, where it appears on phy_wake_det.

2.6 PHY receive
---------------

In a cycle with phy_rx_valid high the PHY presents one new word on every lane. The block never stalls the PHY. Words of lanes whose phy_rx_lane_en is low, or whose phy_rx_lane_up is low, are ignored, except the words of leaving lanes in section 8.2. A word presented while both are high is received, even if one of them falls before the word has left the receiver's alignment and deskew stages (section 5.4). phy_wake_det may be a pulse of a single cycle or a level, and the block acts on any cycle in which it is high.

2.7 APB and interrupt
---------------------

The register port is an APB3 slave without PSTRB and PPROT. Address bits 1:0 are ignored. Each access is carried into the core clock domain and completed there, and apb_pready is low until the core domain has answered, so the number of wait states is not fixed. A read returns the value of the register in the core cycle in which the access is executed, and apb_prdata is zero for a write and for an access that ends with apb_pslverr high.

An access to an unmapped address completes without error, reads zero and has no effect. An access while the core domain is in reset completes with apb_pslverr high, reads zero and has no effect, and so does an access in flight when a core reset asserts. apb_pready is low while the APB domain is in reset.

irq is high in every cycle in which some bit is set in both INT_STATUS and INT_ENABLE (section 11). It is a registered output and is low in core reset.

2.8 Latency
-----------

The latency limits in the table below hold at x16 with the link ACTIVE, no replay running, no sequence missing at the receiver and credits available.

=======  =========  ============================================================
Path     Limit      Measured
=======  =========  ============================================================
TX       12 cycles  From the cycle in which a beat is accepted to the cycle in
                    which phy_tx_data, taken by the strobe, carries the flit
                    that holds the beat's first slot
RX       16 cycles  From the cycle in which phy_rx_valid presents the last word
                    of a flit on the latest lane to the cycle in which rx_tvalid
                    first presents its beat, with rx_tready high
=======  =========  ============================================================

The TX figure includes up to one cycle spent waiting for the strobe and assumes that the lane FIFO is empty and that the packet was presented without bubbles. Lane skew adds its words to the RX figure. The stage budgets that meet both limits are given in the Juja-DLL Architecture, section 3.

3 Flit format
=============

3.1 Layout
----------

A flit is 256 bytes, and byte 0 is sent first. In the block a flit is a 2048-bit vector in which byte i is bits [8i+7:8i]. Every multi-byte field is little-endian in the vector, so the least significant byte of a field is its lowest-numbered byte. The fields are placed as in the table below.

=============  =========  ==========  ==========================================
Bytes          Bits       Field       Content
=============  =========  ==========  ==========================================
0 to 3         31:0       Header      Section 3.2
4 to 243       1951:32    Payload     Slot s (0 to 14) at bytes 16s+4 to 16s+19
244 to 251     2015:1952  CRC         CRC-64 of bytes 0 to 243
252 to 255     2047:2016  RS parity   Two interleaved RS(128,126) codewords
=============  =========  ==========  ==========================================

Payload slot s is bits [128s+127:128s] of the 1920-bit payload and bits [128s+159:128s+32] of the flit.

3.2 Link header
---------------

The header fields are listed in the table below.

=====  =====  =================================================================
Bits   Field  Meaning
=====  =====  =================================================================
31     DATA   1 for a data flit, 0 for a null flit
30:21  SEQ    Data flit: its sequence number. Null flit: the lowest sequence
              number that its sender has not yet transmitted (section 7.2).
20:11  ACK    Cumulative acknowledgement: the last sequence number that the
              sender's receiver has released in order
10:0   MSG    One link message (section 3.3)
=====  =====  =================================================================

Byte 0 holds MSG[7:0], and bit 7 of byte 3 is DATA.

3.3 Link messages
-----------------

The MSG field holds exactly one message. The encodings are listed in the table below, with bit 10 on the left.

=======  ==============  =======================================================
Kind     MSG bits 10:0   Arguments
=======  ==============  =======================================================
CREDIT   1 cc vvvvvvvv   cc is the class and v the cumulative returned credits
                         of that class divided by 4, modulo 256 (section 4.4)
RETRY    01 g oooooooo   g = 0 asks for sequence ACK + 1 + o alone, with ACK
                         taken from the same header. g = 1 asks for go-back-N
                         from ACK + 1, and o is zero.
CONTROL  00 tttt aaaaa   t is the type and a the argument, listed below
=======  ==============  =======================================================

The CONTROL types are listed in the table below. Types 9 to 15 are spare. They are never sent, and a receiver ignores them.

====  ============  ========================  ==================================
Type  Name          Argument                  Use
====  ============  ========================  ==================================
0     NOP           0                         No message
1     INIT_DONE     0 request, 1 answer       Link initialization (section 6.2)
2     WIDTH_REQ     Width code                Request a new transmit width
3     WIDTH_GRANT   Width code                Receiver accepts the width
4     WIDTH_SWITCH  Countdown, 31 to 1        The switch flit is the c-th wire
                                              flit after this one (section 8)
5     IDLE_REQ      0                         Request low-power idle
6     IDLE_ACK      0                         Idle accepted
7     IDLE_NAK      0                         Idle refused
8     RETRAIN       0                         The sender starts a retrain
====  ============  ========================  ==================================

The width codes are listed in the table below. They are the same in CONTROL arguments, training words and registers.

====  =====
Code  Width
====  =====
0     None (status registers before training)
1     x2
2     x4
3     x8
4     x16
====  =====

3.4 CRC-64
----------

The CRC is CRC-64/WE. It uses the ECMA-182 polynomial 0x42F0E1EBA9EA3693, an initial value of all ones and a final XOR of all ones, without reflection. It covers bytes 0 to 243 in byte order, and each byte enters most significant bit first. The 64-bit result is stored little-endian in bytes 244 to 251, so byte 244 holds CRC bits 7:0. The CRC of the ASCII string "123456789" under these conventions is 0x62EC59E3F1A4F00A. Because the initial value and final XOR are nonzero, an all-zero flit fails the check.

The transmitter computes the CRC with ACK and MSG at zero and then corrects it for the stamped fields (section 3.6). The result on the wire is always the CRC of the flit as sent.

3.5 Reed-Solomon FEC
--------------------

The FEC is RS(128,126) over GF(2^8), with field polynomial x^8 + x^4 + x^3 + x^2 + 1 (0x11D), primitive element 0x02 and generator g(x) = (x + 1)(x + 2) = x^2 + 3x + 2. Codeword k (0 or 1) holds the 128 flit bytes whose index is k modulo 2. Symbol m of codeword k is byte k + 2m and the coefficient of x^(127-m). Symbols 0 to 125 are data, byte 252 + k is the parity coefficient of x^1 and byte 254 + k that of x^0. The encoding is systematic, and the parity is the remainder of the data polynomial times x^2 divided by g(x). It is computed over bytes 0 to 251 after the CRC is in place.

The decoder computes two syndromes per codeword, S0 = c(1) and S1 = c(2), where c(x) is the received codeword. The outcome of each codeword follows the table below.

========================  ======================================================
Syndromes                 Outcome
========================  ======================================================
S0 = 0 and S1 = 0         No error detected
S0 != 0 and S1 != 0       p = log(S1) - log(S0) mod 255. If p <= 127, symbol
                          m = 127 - p (byte k + 2m) is XORed with S0 and counted
                          as corrected. If p > 127, uncorrectable.
Exactly one of them zero  Uncorrectable
========================  ======================================================

A flit is uncorrectable when either codeword is. An uncorrectable flit is discarded without a CRC check, exactly as if it had failed one, and it counts in both UNCORRECTABLE and CRC_FAIL. This also discards the rare flit whose only errors lie in the parity bytes, and the retry recovers it. Two or more symbol errors in one codeword exceed the code. About half of such patterns resolve to a position inside the codeword and are miscorrected, and the rest are flagged uncorrectable. A miscorrected flit goes on to the CRC check and fails it, because the CRC covers every data byte.

3.6 Null flits and the late stamp
---------------------------------

A null flit has DATA = 0, the SEQ of section 7.2, the current ACK and MSG, an all-zero payload, and the CRC and parity of that content. Because the CRC and parity are affine in the flit bits, the CRC and parity of a null flit are fixed columns of the 32 header bits XORed onto the values for a zero header, which are CRC 0x8536E35EFBC62471 and parity 0x53B2EA6D (bytes 252 to 255 equal 6D EA B2 53).

A receiver treats a flit as a clean null flit when DATA is 0, its payload is all zero and its CRC and parity equal those computed from its received header in this way. A clean null flit bypasses the FEC and CRC engines and its header is trusted. Any other flit with DATA = 0 goes through correction and the CRC check, and its header is trusted if the CRC passes. A trusted null flit never reaches the reorder buffer.

The header of every wire flit, data or null, is written at the last stage before striping, in wire order. ACK and MSG therefore come from the state at the moment the flit goes onto the wire, and cumulative values leave in non-decreasing order.

3.7 Worked examples
-------------------

The data flit in the table below carries one 4-slot packet of class 1 (descriptor 0x0103) followed by the pad code. Its header is DATA = 1, SEQ = 5, ACK = 0x3FF and MSG = NOP, which is 0x80BFF800. Bytes 6 to 67 hold the values 0x02 to 0x3F in order, and every other payload byte is zero.

=============  ==========================  =====================================
Bytes          Value                       Note
=============  ==========================  =====================================
0 to 3         00 F8 BF 80                 Header 0x80BFF800, little-endian
4 to 5         03 01                       Descriptor, 4 slots, class 1
6 to 67        02 03 ... 3F                Packet data
68 to 243      00                          Pad code in slot 4, then zeros
244 to 251     C2 C2 94 80 40 1A 0E 4D     CRC 0x4D0E1A408094C2C2
252 to 255     0F 0F AB 62                 Parity: codeword 0 is 0F (x^1) and
                                           AB (x^0), codeword 1 is 0F and 62
=============  ==========================  =====================================

The syndromes of that flit are zero in both codewords. Three error patterns in its codeword 0 give the outcomes in the table below.

========================  ============  ========================================
Error                     S0, S1        Outcome
========================  ============  ========================================
Byte 100 XOR 0x5A         0x5A, 0xD9    log 0xD9 = 96, log 0x5A = 19, p = 77,
                                        m = 50, byte 100 corrected
Bytes 10 XOR 0x33 and 40  0x44, 0xD6    p = 238, uncorrectable
XOR 0x77
Bytes 32 XOR 0x1F and 68  0x5D, 0xE5    p = 113, byte 28 is miscorrected, and
XOR 0x42                                the CRC check then fails
========================  ============  ========================================

A null flit with header DATA = 0, SEQ = 6, ACK = 4 and MSG = CREDIT class 2 value 0x10 (header 0x00C02610) has bytes 0 to 3 equal to 10 26 C0 00, CRC 0x056B5E6C1158DC53 (bytes 244 to 251 equal 53 DC 58 11 6C 5E 6B 05) and parity bytes A3 B2 7F 02.

4 Packets and credits
=====================

4.1 Descriptor and pad code
---------------------------

A packet is 4 to 256 slots (64 bytes to 4 KiB). The first two bytes of every packet are its descriptor, written by the transaction layer and stored little-endian in bytes 0 and 1 of the packet's first slot. The descriptor fields are listed in the table below.

=====  ========  ===============================================================
Bits   Field     Meaning
=====  ========  ===============================================================
7:0    LEN_M1    Packet length in slots minus one, 3 to 255
9:8    CLASS     Credit class, below CLASSES
15:10  Reserved  Zero
=====  ========  ===============================================================

A descriptor of all zeros is the pad code. It means that the rest of the flit is empty. A descriptor is valid when its reserved bits are zero, LEN_M1 is at least 3 and CLASS is below CLASSES. The pad code is never valid as a packet descriptor, and on the TX stream it may only end a beat (section 4.2).

4.2 Packing on transmit
-----------------------

The packer takes the slot stream of the TX stream and places packets back to back, in slot order, into the 15 slots of a flit. A packet may cross any number of flit boundaries, and framing follows from the descriptors alone. Packets are placed strictly in the order of the slot stream, so a packet that waits for credits also holds every packet behind it. The credits of a packet are ceil(slots / 4), and they are consumed when its descriptor is placed. A packet is placed only when its class has at least that many credits available.

The open flit is closed and handed on in one of two cases:

- Its 15 slots are filled.
- It holds at least one slot, the last packet placed in it is complete, the flit builder can take a flit, and the next packet is either not yet present in the packer or present but short of credits.

A flit closed early carries the pad code in the slot after its last packet, and every later slot of that flit is zero. A flit whose last packet is incomplete waits for the rest of that packet, and null flits fill the wire meanwhile. At full load every flit is therefore full, and at light load a packet presented without bubbles leaves without waiting for more.

A slot marked with tx_tsop that holds the pad code ends the beat. That slot and the later slots of the beat are ignored, so the transaction layer may use the pad code to close a beat early. Like any marked slot, it must sit where a descriptor is expected. The packer checks framing at every other slot where its parser expects a descriptor, and either of the following is a fatal framing error:

- The descriptor is not valid.
- tx_tsop is low for a slot that must hold a descriptor, or high for a slot inside a packet.

The beat that holds the error is accepted and dropped as a whole. The error is registered, so the beat after it may also be accepted, and it is dropped too. From the next cycle the packer accepts nothing more, TX_FATAL is set in LINK_STATUS and the TX_FRAMING interrupt is raised. Packets placed before that beat are sent, and the link keeps running with null flits. The condition is cleared by a link-down, including one caused by writing LINK_EN to 0, and by a core reset.

After a core reset, a link-down or a write of LINK_EN to 0, the packer clears its parser and discards the slots of the TX stream up to the first slot with tx_tsop high, which it parses as a descriptor. Discarded slots consume no credits. This recovers framing when the transaction layer was part way through a packet.

4.3 Delivery on receive
-----------------------

The unpacker parses the descriptors of released flits in the same way as the packer, without credit checks, and presents each flit as one beat (section 2.3). A pad code where a descriptor is expected ends the flit's data. An invalid descriptor where a descriptor is expected is a receive framing error. The slots before it are delivered, with no beat when it is in slot 0, and every later released flit is dropped. The error cannot be recovered in place, so the block raises the RX_FRAMING interrupt and takes the link down (section 10.3), which resets both ends.

4.4 Credits
-----------

Credits are counted per class in units of 64 bytes (four slots). Each end keeps the following per class:

- For its transmitter, a limit (credits granted by the far end since link-up) and a consumed count. The available credits are the limit less the consumed count, and they are shown on tx_credits.
- For its receiver, a held count (credits of packets delivered to the transaction layer and not yet released) and a returned count (credits returned to the far end since link-up, including the initial grant).

When a packet's first slot is delivered on the RX stream (the beat is taken with rx_tvalid and rx_tready high), the credits of the whole packet are added to the held count of its class. A delivery that raises a held count above the advertised total of its class is a protocol error and raises the PROTOCOL interrupt. A packet later cut by an abort beat stays in the held count, and the transaction layer releases its credits when it discards it. A release on rx_credit_release lowers the held count and raises the returned count by the same amount.

The receiver sends the returned count of each class as CREDIT value floor(returned / 4) mod 256. Up to 3 credits per class can therefore wait for the next unit of 4. At link-up (entry to INIT) the returned count of class c starts at CREDIT_ADV[c] less the held count of class c, or at zero if the held count is larger, and the consumed count and limit start at zero. The first CREDIT of class c that the transmitter receives after link-up sets its limit to 4v. Each later CREDIT of value v adds 4 x ((v - v_last) mod 256) to the limit, where v_last is the previous value received for that class. A CREDIT that would make the available credits of a class exceed 1,020 is a protocol error. The check is made after the consumption of the same cycle, so the available credits compared with 1,020 are the new limit less the consumed count including any packet that takes credits in that cycle. It adds nothing to the limit and raises the PROTOCOL interrupt, and its value still becomes v_last. A CREDIT for a class at or above CLASSES is ignored.

The advertised total per class is 0 to 1,020 credits, so that the difference between two received values never exceeds 255 units. A class that carries 4 KiB packets must advertise at least 67 credits, because up to 3 credits can be held back and the largest packet needs 64. A class that advertises 0 carries no packets. CREDIT_ADV takes effect at the next link-up, and software must not lower it below the class's CREDIT_HELD value while the link is down.

The held count of every class is kept across a link-down and a write of LINK_EN to 0, and it is cleared only by a core reset. The transaction layer of an end whose core domain is reset must therefore discard every packet it holds from that end without releasing credits for them. This keeps the grant after a link-down within the space that is really free.

Each end sends the CREDIT of every class at least once in every 16 consecutive wire flits outside a width-switch countdown, changed or not, so a lost header delays a return but never loses it.

5 Lanes
=======

5.1 Striping
------------

At width W the flit is carried by lanes 0 to W-1, and every other lane is disabled. Flit chunk k (bytes 16k to 16k+15, k from 0 to 15) goes to lane k mod W as word k div W of that lane's share of the flit. Byte j of a chunk is bits [8j+7:8j] of the word. A flit starts in the same word slot on every active lane, and flits follow each other without a gap. The figures for each width are listed in the table below.

=====  ===============  ==============  ==========================================
Width  Words per lane   Word slots per  Chunks on lane 0
       per flit         flit
=====  ===============  ==============  ==========================================
x16    1                1               0
x8     2                2               0, 8
x4     4                4               0, 4, 8, 12
x2     8                8               0, 2, 4, 6, 8, 10, 12, 14
=====  ===============  ==============  ==========================================

5.2 Scrambler
-------------

Every lane has its own additive PRBS31 scrambler with polynomial x^31 + x^28 + 1 and a 31-bit state. For bit i of a word, from bit 0 to bit 127, the mask bit is state bit 30, and the state then shifts left by one and takes state[30] XOR state[27] into bit 0. A flit word is sent XORed with the 128-bit mask, and the state advances by 128 steps for every flit word sent on the lane. Training words are sent unscrambled and do not advance the state.

The first flit word that follows a training word on lane l is scrambled from the seed 0x7FFFFFFF XOR (l << 24). For lane 0 the seed is 0x7FFFFFFF, the first mask is 0x0E3800001F800000380000007FFFFFFF and the state after that word is 0x0000FFF0. For lane 3 the seed is 0x7CFFFFFF.

5.3 Training word
-----------------

A training word is a 128-bit lane word with the fields listed in the table below.

=======  ========  =============================================================
Bits     Field     Content
=======  ========  =============================================================
63:0     SYNC      0xB4E21D876A39C5F0
68:64    LANE      Lane number
73:69    WCOUNT    Wire-word count of this word slot, modulo 32
76:74    WIDTH     Sender's current transmit width code
78:77    DEPTH     Sender's DEPTH: 0 is 64, 1 is 128, 2 is 256
79       RESEED    1 in the last word of a training sequence, after which the
                   lane's scrambler restarts from its seed
80       LIVE      The sender holds link-layer state from before this training
81       ALIGNED   The sender's receiver is aligned for this training
                   (section 5.5, step 2)
95:82    Reserved  Zero
127:96   CHECK     Bitwise complement of bits 95:64
=======  ========  =============================================================

A word is a training word when its SYNC field matches and its CHECK field is the complement of bits 95:64. A receiver reads DEPTH code 3 as 64. As an example, lane 3 with WCOUNT 9, width x16, DEPTH 256, RESEED 1, LIVE 1 and ALIGNED 0 sends 0xFFFE2EDC0001D123B4E21D876A39C5F0.

5.4 Wire-word count and alignment
---------------------------------

Each transmitter keeps a 5-bit wire-word count that advances in every strobe cycle and runs freely from core reset. Every training word carries the count of the word slot in which it is sent, on whichever lane.

A receiver aligns each lane by finding the bit rotation at which the lane's words are training words with the lane number of that lane. A lane is aligned after two consecutive training words at one rotation. The search keeps running, so a lane whose bit offset changes realigns during its next training. A training word with another lane number is never accepted, so such a lane never aligns, and each such word sets the lane's bit in LANE_FAULT (section 11.4).

When phy_rx_lane_up of a lane falls, the words that the lane took before are still received, including those that wait in its deskew delay, and its words from the fall on are ignored. The lane keeps its alignment and deskew for 9 further cycles with phy_rx_valid high, enough for its last words to leave the deepest deskew delay, and then clears them. It aligns afresh after that, even if phy_rx_lane_up has risen again meanwhile.

The receiver then deskews the aligned lanes against each other by their WCOUNT values. The first lane deskewed sets the reference count, and every later lane is delayed by its WCOUNT less the reference. A lane later than every deskewed lane holds the receiver output for the difference and delays the deskewed lanes further, and no word or flit is lost. A lane whose delay would fall outside 0 to 8 words is not deskewed, and its bit in LANE_FAULT is set. When the latest lane leaves, as in a narrowing, the delays shrink to what the remaining lanes need. A word slot without a PHY word then passes the next stored word of every lane, so no word is lost, and at 64 GT/s a shrink of 8 words ends within 128 cycles. A lane is ready once it is aligned and deskewed and a word with RESEED = 1 has passed at its final delay, and the flits after that word are received from it.

A lane that returns for a wider width trains while the other lanes carry flits, and its WCOUNT places it against those lanes within the same 8-word range at every width. Lanes are not reversed or repaired, so a dead lane inside the requested width prevents training.

A flit is passed to the FEC decoder only when every one of its words on the lanes below the receive width came from a ready lane while the lane was up, and none of them is a training word. Any other flit is dropped and counted in DROPPED (section 11.6). While lane 0 is not ready, no flit is framed at all.

5.5 Training sequence
---------------------

Training words are sent in sequences of 8 word slots that start where the wire-word count is a multiple of 8. The last word of a sequence carries RESEED = 1 and the others carry RESEED = 0. A lane starts or stops sending training words only at a sequence boundary, so the word after a lane's last training word is always scrambled from the seed. A lane that sends training words is disabled only after the RESEED word of its sequence, also when a dropped widening, a link-down or a write of LINK_EN to 0 ends its use, and the words that it sends in DISABLED carry LIVE = 0. The start of flits, and the transmit width while no flits run, also change only at a sequence boundary where no flit is partly sent. After a link-down the transmit width and the lane enables change to SW_WIDTH together, at the boundary after the first sequence whose last word slot falls in the link-down, or at once while every transmit lane is disabled (section 10.3). A lane that carries neither a training word nor a flit word sends its scrambler mask alone and advances its scrambler. A lane whose transmitter has just been enabled sends zero in its first one or two word slots, and its scrambler state is undefined until it sends a word with RESEED = 1. A lane therefore carries no flit word from its enable until it has sent a word with RESEED = 1.

The same training procedure brings the link up (state TRAIN), retrains it (RETRAIN) and leaves idle (WAKE). LIVE is 0 in TRAIN and 1 in RETRAIN and WAKE. The procedure runs as follows:

1. The transmitter sends training sequences on lanes 0 to W-1 of its transmit width W. The receiver enables all LANES lanes and takes the far end's width Wp from the WIDTH field. A WIDTH code outside x2 to LANES does not let the training complete.
2. Once its receiver has received a far training word in this training and lanes 0 to Wp-1 are aligned and deskewed, which they may be from before the training, the end sets ALIGNED in its training words. The training of an end is complete when its receiver is aligned in this way, the far end's LIVE equals its own, the far end's ALIGNED mark is 1, and it has sent at least N further training sequences since all of these became true. The far LIVE is that of the far training words received since the end's own training began, on any lane. The far ALIGNED mark is the ALIGNED field of the latest far training word received on lane 0 since then, and it is 0 before the first. Only a sequence whose first word is sent after all of these became true counts, so a sequence already under way at that moment is not one of the N, and every word of a counted sequence carries ALIGNED = 1. If a condition fails during the count, the count starts again once all hold. N is 64 in TRAIN and RETRAIN and 8 in WAKE, and it follows the end's own state, so an end in WAKE counts 8 even while the far end retrains and counts 64 (section 9.3). The end then starts its first flit at the next sequence boundary on every lane.
3. The receiver takes the word slot after a training word on lane 0 as the start of a flit, and every training word on lane 0 restarts its flit framing. After the far end's first flit it keeps lanes 0 to Wp-1 enabled, disables the others and records the far end's DEPTH and width.

An end keeps sending training until its own receiver is aligned, so the two ends always train at the same time. Because the far ALIGNED mark is a condition, an end never completes while the far receiver is not aligned, and the later receiver is aligned before either end stops training. This matters most for the 8 sequences of a wake, because the two receivers can align more than 8 sequences apart when the PHY lock times of the two directions and the alignment searches differ. The mark is held after the far training ends, so an end whose far end has completed first still counts to N. A far receiver that never aligns keeps the end training until its training timeout (section 10.3).

After TRAIN the end waits in INIT, where it takes the far words with LIVE = 0 as the rest of the far TRAIN. Its wait for the far end's first flit is limited by TRAIN_TIMEOUT, when it is not 0, counted from the entry to INIT. At the limit the end raises TRAIN_TIMEOUT and returns to TRAIN as on a training timeout in TRAIN, and both ends train again. Nothing is lost, because tx_tready is low in INIT (section 2.2). The same limit holds in INIT after a retrain that began there, and a far end still in RETRAIN then takes its link down on the words with LIVE = 0. After a retrain or a wake that returns to ACTIVE, the limit is counted from the entry to ACTIVE, and reaching it starts a retrain (section 10.1), because the end holds live state. The health timer does not run before the far end's first flit, so it never ends this wait.

A training word received while a receiver waits for the far end's first flit is part of that training. Only after that flit does a training word in place of a flit word start a retrain (section 10.1). The far end's first flit is the first flit framed after a training word of the current training. Flits that the far end sent before its training began can still be in the receive path when its training words are first decoded, and they never count as its first flit. A far training word on an active receive lane after the far end's first flit, while this end still trains, shows that the far end has started a new training. The end then drops that first flit, and the far end's first flit is taken again after the new training, so the end starts no retrain on that training once its own completes. Two ends that retrain one after the other therefore complete in turn and never retrain each other again.

The two ends complete their training at different times, because each counts its N sequences from the point where its own conditions hold. The end that completes first enters INIT or ACTIVE and sends flits while the far end's training words still arrive. It treats them as the far end's training and starts no retrain on them, unless they show the far ALIGNED mark falling (below). The gap is widest when an end in WAKE faces a far end in RETRAIN, where the woken end can run flits for about 56 sequences before the far end completes. After TRAIN the far end completes within 65 sequences of the end, because its receiver was aligned before the end began to count, and TRAIN_TIMEOUT must exceed that time to let the wait end normally. After a training with LIVE = 1, a far training word with LIVE = 0 before the far end's first flit shows that the far end has given up its training and started again from fresh state, as after its training timeout or a core reset, and the end takes its link down at once (section 10.3). After TRAIN such a word is only the rest of the far end's TRAIN.

A far receiver can still lose a lane after the end has completed, for example when phy_rx_lane_up of a lane falls during the end's last counted sequence. The lane then clears its alignment and realigns only on training words (section 5.4), so the far end trains on and its training words show ALIGNED falling. An end that waits for the far end's first flit and receives a far training word on lane 0 with ALIGNED = 0 after one with ALIGNED = 1 therefore starts a retrain at once, as on a far trigger and without sending RETRAIN (section 10.2). Both ends then complete again by this procedure. In INIT after TRAIN the far words with LIVE = 0 turn that retrain into a link-down and a new TRAIN (section 10.2), which loses nothing.

The far end receives these flits while it still trains, once its lanes are ready. In RETRAIN and WAKE its receiver processes them as in ACTIVE: their headers are trusted, their data is delivered, and the end acknowledges them, or asks again for those that failed, in the headers of its own flits once its training is complete. In TRAIN its receiver holds the state of a link-down until it enters INIT (section 6.2), so these flits are discarded. Nothing is lost by this, because an end sends only CREDIT and INIT_DONE in INIT, and both are repeated.

6 Link states
=============

6.1 States
----------

The link state of an end is reported in LINK_STATUS with the codes listed in the table below.

====  ==========  ==============================================================
Code  State       Meaning
====  ==========  ==============================================================
0     DISABLED    LINK_EN is 0, and every lane is disabled
1     TRAIN       Training from fresh state, LIVE = 0
2     INIT        Trained, and exchanging the initial credits
3     ACTIVE      Carrying traffic
4     IDLE_ENTRY  Idle agreed, sending the closing flits before sleep
5     SLEEP       Every lane asleep
6     WAKE        Training to leave idle, LIVE = 1
7     RETRAIN     Training with the link-layer state kept, LIVE = 1
====  ==========  ==============================================================

The transitions are listed in the table below. A link-down always resets the sequence, replay, reorder and credit state of the end (section 10.3).

==========  ==========  ========================================================
From        To          Condition
==========  ==========  ========================================================
any         DISABLED    LINK_EN written to 0, a link-down unless the state is
                        DISABLED or TRAIN
DISABLED    TRAIN       LINK_EN is 1
TRAIN       INIT        Training sequence complete
TRAIN       TRAIN       Training timeout (TRAIN_TIMEOUT interrupt)
INIT        TRAIN       No far first flit within TRAIN_TIMEOUT of the entry to
                        INIT (TRAIN_TIMEOUT interrupt, section 5.5)
INIT        ACTIVE      Every class of the far end heard and INIT_DONE received
                        (LINK_UP interrupt)
ACTIVE      IDLE_ENTRY  Idle agreed (section 9)
IDLE_ENTRY  SLEEP       Sleep conditions met (section 9)
SLEEP       WAKE        Wake event (section 9)
IDLE_ENTRY  WAKE        phy_wake_det high without a retrain trigger
                        (section 9.3)
WAKE        ACTIVE      Training sequence complete
INIT,       RETRAIN     Retrain trigger (section 10.1), or far ALIGNED falling
ACTIVE,                 before the far end's first flit (section 5.5)
IDLE_ENTRY
RETRAIN     INIT or     Training sequence complete, back to INIT if the retrain
            ACTIVE      began in INIT
RETRAIN,    TRAIN       Link-down: training timeout, far end LIVE = 0 or
WAKE                    receive framing error
INIT to     TRAIN       Link-down: receive framing error, or far end LIVE = 0
IDLE_ENTRY              after a training with LIVE = 1 (section 5.5)
==========  ==========  ========================================================

The two ends of a link leave TRAIN, RETRAIN and WAKE at different times. An end that has left one of them while the far end's training words still arrive stays in its new state, unless those words carry LIVE = 0 after a training with LIVE = 1 or show ALIGNED falling from 1 to 0, or its wait for the far end's first flit exceeds TRAIN_TIMEOUT (section 5.5).

6.2 Initialization
------------------

When TRAIN completes, the end enters INIT with fresh state: N = U = 0 at the transmitter, R = H = 0 at the receiver (ACK = 0x3FF), empty replay and reorder buffers, and credits set up as in section 4.4. The receiver processes flits from entry to INIT on.

In INIT each end sends the CREDIT of every class. Once it has heard a CREDIT of every class of the far end, it sends INIT_DONE with argument 0, and it repeats it RETRY_TIMEOUT cycles after each time it is stamped while it stays in INIT. An end enters ACTIVE when it has heard every class and has received INIT_DONE with either argument. An end in ACTIVE answers every trusted INIT_DONE with argument 0 by sending INIT_DONE with argument 1, which is never answered. An INIT_DONE with argument 0 that arrives in INIT is answered in the same way once the end is ACTIVE. An end that lost its partner's only INIT_DONE therefore still gets one. Data flits are sent only from ACTIVE on.

7 Retry and reorder
===================

7.1 Sequence numbers
--------------------

Sequence numbers are 10 bits and wrap. Every comparison is made as a distance d(a, b) from a base, and "below" and "above" in this section refer to those distances. The window of an end's transmitter is the smaller of its own DEPTH and the far end's DEPTH from the training words, so the far receiver's reorder buffer can always hold what is sent.

7.2 Transmitter
---------------

The transmitter keeps N, the sequence number of the next new data flit, and U, the oldest sequence number not yet acknowledged. The replay buffer holds the flits U to N-1. A new data flit may be issued only while d(N, U) is below the window. It takes SEQ = N, its payload is stored at N, and N advances. The SEQ of a null flit is one above the SEQ of the last new data flit placed on the wire, in wire order, or 0 if there has been none since link-up. A replayed flit keeps its SEQ and payload and gets the header fields of the moment it goes onto the wire.

A trusted header from the far end is processed ACK first, then MSG. An ACK value a is valid when d(a + 1, U) is at most d(N, U). It then sets U = a + 1 and frees the entries below. An invalid ACK is ignored and raises the PROTOCOL interrupt, and the MSG of its header is still processed. The transmitter keeps no acknowledgement timer.

A selective RETRY with offset o asks for s = a + 1 + o, where a is the ACK of the same header, valid or not. If d(s, U) is below d(N, U), s is put in the selective queue. Otherwise the request is ignored. The selective queue holds 8 requests, and a request that finds it full is dropped, because the receiver's timer repeats it. A go-back RETRY starts a walk at U that resends every entry up to the N - 1 of the moment it arrives, and a go-back received during a walk restarts it at U. A go-back and a retrain both empty the selective queue.

A selective request is merged, and adds nothing, when s is already queued or the running walk has not yet read it. A request for an entry that has already been read for replay and is waiting to be sent is queued again, so that entry is sent twice.

Replays go before new flits. The selective queue is served in arrival order ahead of the walk. A queued request and a walk both skip entries that an ACK has freed meanwhile. A replay read from the buffer in the same cycle as an ACK frees its entry may still be sent, and the receiver then discards it as a duplicate. After a retrain the transmitter starts a walk at U (section 10.2).

7.3 Receiver
------------

The receiver keeps R, the next sequence number to release, and H, one above the highest new sequence number seen. The ACK that it sends is R - 1. The reorder buffer holds data flits between R and H, indexed by sequence number modulo DEPTH. A sequence number in that range that is neither stored nor released is missing. The receiver tracks up to four missing sequence numbers as holes, each with a timer and a flag that marks a repeated request.

A data flit that passes its CRC check, with SEQ s and d = d(s, R), is handled as in the table below, where h = d(H, R).

=================  =============================================================
Case               Action
=================  =============================================================
d >= 512           Below R: a duplicate, discarded and counted
d < h, stored      A duplicate, discarded and counted
d < h, missing     Stored. A tracked hole at s is freed.
h <= d < DEPTH     New. The sequences H to s-1 become missing (section 7.4), s
                   is stored, and H becomes s + 1.
DEPTH <= d < 512   Cannot be stored: discarded, and a go-back is requested
=================  =============================================================

A trusted null header with SEQ n and d = d(n, R) makes the sequences H to n-1 missing and sets H = n when d is above h and at most DEPTH. A null with d above DEPTH is ignored. A flit that fails its CRC check or is uncorrectable is discarded and counted, and its header is never used. Losses are therefore found only from the sequence numbers of later trusted headers. The header of every trusted flit is processed as in section 7.2, including duplicates and data flits beyond the window.

The flit at R is released as soon as it is present and the RX stream logic can take it, and R then advances. Release runs at up to one flit per cycle. A released flit is covered by the ACK and, unless the link goes down, always reaches the RX stream. A flit counts as stored from its sequence check on, including while it waits to be written, so a copy that arrives meanwhile is a duplicate. A flit that arrives at R bypasses the buffer only when the flit after it is not stored, no release read is in flight and the stream logic is ready, so the bypass never changes the release order. A stall of rx_tready stops release, so the ACK stops and the far transmitter stops at its window, with no replay.

When a data flit fills the missing sequence number at R while the flit at R + 1 is stored, the filling flit and every stored flit after it up to the next missing sequence number are released in consecutive cycles, one flit per cycle, whatever arrives meanwhile. This holds at every DEPTH and width while rx_tready is high from the cycle in which the filling flit's last word arrives until the last of these beats is taken, and the link stays up. The beats then follow the times in the table below, where L is the cycle in which phy_rx_valid presents the last word of the filling flit on the latest lane. The figures assume no lane skew and no bit offset, and skew and bit offsets add their words as in section 2.8.

=========================================  =====================================
Beat                                       Presented in cycle
=========================================  =====================================
Filling flit at R                          L + 14, one cycle later than a flit
                                           at R whose next flit is not stored
Stored flit at R + k, for every k up to    L + 14 + k
the next missing sequence number
=========================================  =====================================

A flit that arrives meanwhile and fills the next missing sequence number extends the run and is released after it in order, but the bound does not cover it.

7.4 Holes, retry requests and go-back
-------------------------------------

When a trusted header makes g new sequences missing and the tracked holes plus g are at most four, each new sequence becomes a tracked hole and a selective request for it is queued for the header stamp. Otherwise the receiver requests a go-back, and the new sequences stay untracked.

A selective request is stamped once. The hole's timer starts at RETRY_TIMEOUT when the request is passed to the header stamp. When the timer expires and the hole is still missing, a second selective request is queued, and the timer restarts when that request is passed on. When the second timer expires and the hole is still missing, the receiver requests a go-back. A request whose sequence is no longer missing when its turn to be stamped comes is dropped.

A go-back request is stamped once, as RETRY with g = 1. Another go-back trigger while it waits to be stamped is merged with it. When it is requested, every tracked hole becomes untracked and its pending requests are dropped. H and the stored flits are kept, so the flits resent by the walk fill the missing sequences and the others are discarded as duplicates. Later gaps above H are tracked again as usual.

The go-back timer runs while any sequence below H is missing. It is held at GOBACK_TIMEOUT while nothing is missing, and it is loaded again whenever R advances, a missing sequence is filled or a go-back is requested. When it expires, the receiver requests a go-back. This covers a lost go-back request and a flit lost again during a walk, whether or not its sequence is tracked. A hole filled in the cycle in which its timer expires counts as filled. A missing sequence filled in the cycle in which the go-back timer expires also counts as filled, so the timer is loaded again and no go-back is requested.

7.5 Header stamping
-------------------

Every wire flit carries ACK = R - 1 as R stood in the cycle before the flit is stamped, so ACK values on the wire never decrease. The MSG of each wire flit is chosen by the first rule in the table below that applies.

========  ======================================================================
Priority  Message
========  ======================================================================
1         WIDTH_SWITCH, in each of the 31 wire flits of a countdown, except
          that one of them may carry a pending RETRY instead
2         CREDIT of the class stamped least recently, once that class has gone
          15 counted headers without a CREDIT
3         CREDIT of every class, least recently stamped first, in the first
          CLASSES wire flits after entry to INIT, WAKE completion or RETRAIN
          completion
4         RETRY, go-back before selective, and among selective requests the
          lowest hole-table entry first
5         CONTROL, including RETRAIN, in the order the requests arose
6         CREDIT of the lowest class whose value has changed since it was last
          sent
7         CREDIT of the class stamped least recently
========  ======================================================================

Counted headers are the wire flits outside a countdown, so rule 2 puts every class into any 16 consecutive counted headers. When the first flit after training is stamped, the classes count as stamped in the order 0 to CLASSES-1 just before it, so rule 3 starts with class 0.

Because rule 7 always applies, NOP is not sent after training, and a receiver ignores it. A CONTROL request other than an answer is repeated RETRY_TIMEOUT cycles after each time it is stamped until it is answered or no longer needed. An answer (INIT_DONE with argument 1, WIDTH_GRANT, IDLE_NAK) is sent once for each request received, and requests of one type that arrive before the answer is stamped share one answer (a WIDTH_REQ for another width is ignored then, section 8.3). IDLE_ACK is repeated by rule 5 in every header it can take until the requester's lanes go quiet (section 9).

Rule 5 stamps one CONTROL message at a time. Requests that arise in the same cycle go in the order RETRAIN, INIT_DONE answer, INIT_DONE, WIDTH_REQ, WIDTH_GRANT, IDLE_REQ, IDLE_ACK and IDLE_NAK. A request that has been handed to the header stamp is sent even if it is no longer needed by then, so a far end can receive one repeat after it has answered. It answers that repeat as usual, and the requester ignores the second answer. A request is handed over only while it is needed, so a request that a retrain, a link-down or an abandoned change drops (sections 8.3 and 10.2) is not handed over in the cycle of the drop.

8 Width changes
===============

Each direction has its own width, chosen by its transmitter and followed by the far receiver. Widths are x2 to LANES. A change acts on flit boundaries and not on sequence order, so it may overlap a replay or a go-back walk. Traffic continues through it.

8.1 Choosing the width
----------------------

With AUTO_WIDTH at 0 the transmitter's target width is SW_WIDTH, and it changes to it directly, in one step, whenever the two differ. With AUTO_WIDTH at 1 it measures its load in fixed windows of 1,024 cycles. At the end of each window it compares D, the data flits (new and replayed) put on the wire in the window, with the capacity C = 60 x W of the current width W. It widens by one step when 256 x D exceeds UP x C and W is below LANES, and it narrows by one step when 256 x D is below DOWN x C and W is above x2. UP and DOWN are the fields of WIDTH_THRESH.

A change is started only in ACTIVE, with no other change in progress, no idle outstanding and the training of the link complete. It becomes due in the first cycle in which the target differs from the current width while these conditions hold, and it is in progress from the next cycle until its switch flit or until it is abandoned. Idle is outstanding at an end from the cycle of its decision to send IDLE_REQ or IDLE_ACK (section 9.1) until IDLE_NAK ends its request or the link next enters ACTIVE from another state. A change whose target differs in the cycle of that decision is therefore refused. A target from SW_WIDTH is taken up once idle is no longer outstanding. With AUTO_WIDTH at 1, a step whose change has not started when the end leaves these conditions is dropped, and a later load window decides again. A target that changes during a change is taken up after it. A load window that ends during a change or while idle is outstanding is not used.

8.2 Narrowing
-------------

The transmitter sends WIDTH_REQ with the new width. The far receiver answers WIDTH_GRANT with the same width at once. On the grant the transmitter runs the countdown (section 8.4), and after the switch flit it disables the lanes that are no longer used. The receiver disables them after the switch flit.

The far PHY can report the leaving lanes down while their last words at the old width still wait in the receiver's deskew. Once a trusted countdown header has placed the switch flit, the leaving lanes are therefore no longer active receive lanes (section 10.1), and the receiver keeps taking their words up to the switch flit whatever phy_rx_lane_up shows. A receiver that has placed no switch still treats a leaving lane that goes down as a lost lane.

8.3 Widening
------------

The transmitter enables the returning lanes and sends training sequences on them (section 5.5), while the active lanes carry flits. It then sends WIDTH_REQ with the new width. The far receiver enables the returning lanes when it receives WIDTH_REQ, aligns them against the active lanes, and answers WIDTH_GRANT once they are aligned. On the grant the transmitter runs the countdown. The returning lanes carry training sequences up to the switch flit and flit words from it on, each scrambler starting from its seed.

The transmitter sends the first WIDTH_REQ once every returning lane has sent one complete training sequence since its enable, so the flit that carries the request starts on the wire after the last word of that sequence. The receiver ignores a WIDTH_REQ whose width lies outside x2 to LANES. It grants a WIDTH_REQ for its current width without a change, and it grants a repeated WIDTH_REQ for the width it has already granted again without leaving that change.

A WIDTH_GRANT can wait to be stamped, for example behind the receiver's own countdown. A WIDTH_REQ for another width that arrives from the time the receiver decides to grant until that grant is stamped is ignored, and the transmitter's next repeat is taken as a new request. Every grant therefore names the width that the receiver is ready for when it is stamped, and a widening is never granted before its returning lanes are aligned.

If no grant arrives within TRAIN_TIMEOUT cycles of the first WIDTH_REQ, the transmitter abandons the change, disables the returning lanes and raises the WIDTH_FAIL interrupt. The same limit applies to a narrowing. The abandoned width is not requested again until the target changes or the link leaves ACTIVE, so a dead returning lane does not raise WIDTH_FAIL over and over. With AUTO_WIDTH at 1 the abandoned step stays the target, and a load window that asks for the same step leaves it there. The target changes when a window asks for the current width or the step the other way, or when the step is dropped as in section 8.1. A receiver that has enabled returning lanes disables them again if they are not aligned within TRAIN_TIMEOUT cycles of the last WIDTH_REQ received.

A receiver that has granted a change drops it when no countdown header has placed the switch flit within TRAIN_TIMEOUT cycles of the later of the last WIDTH_REQ it received and the last WIDTH_GRANT it sent, and never while a grant waits to be stamped. It then disables any returning lanes and keeps its width, and the change is no longer in progress at the receiver (section 9.1). Each grant answers a request that the transmitter sent after its first, so a receiver whose every grant was lost drops the change only after the transmitter has abandoned it. A WIDTH_REQ that arrives after that is treated as a new request. TRAIN_TIMEOUT must therefore exceed the time from a WIDTH_GRANT to its first countdown header at the receiver, which is the round trip of the link plus up to 8 wire flits.

The transmitter takes a WIDTH_GRANT for its new width only from the cycle after the one in which the first WIDTH_REQ of the change is stamped, in a narrowing as in a widening. A grant that arrives earlier, including in the cycle of that stamp, is ignored, and the change goes on with its requests as if the grant had not arrived. Such a grant cannot answer a request of this change. It answers a request of an earlier change to the same width, abandoned while its grant was on the way or answered twice, and the far receiver then holds that change only until TRAIN_TIMEOUT cycles after the old grant, with no request of this change on the way to renew it. A grant that arrives after the stamp left the far receiver less than a round trip before the first WIDTH_REQ reaches it. The receiver therefore still holds the granted change when that request arrives, takes it as a repeat and keeps the change for TRAIN_TIMEOUT cycles from it, so both ends switch at the same switch flit. A WIDTH_REQ for another width that an abandoned change handed to the header stamp, and that is stamped after the next change has started, is not a request of that change.

8.4 Countdown and switch
------------------------

On the grant the transmitter stamps WIDTH_SWITCH with countdown 31, 30 and so on down to 1 into 31 consecutive wire flits at the old width. The wire flit after the one with countdown 1 is the switch flit, the first flit at the new width. The switch flit always starts at a word slot whose wire-word count is a multiple of 8, so that returning lanes leave training at a sequence boundary. The transmitter therefore delays the start of the countdown by up to 7 wire flits at x16, 3 at x8 and 1 at x4. One of the 31 headers may carry RETRY in place of its WIDTH_SWITCH, and the count still advances over it. A receiver acts only on a trusted countdown header that it checks before the switch flit reaches its destriper, which holds at every width for countdown 11 or more, and it then knows that the switch flit is the c-th wire flit after that header, where c is its countdown. It counts wire flits, including those that fail their CRC check. At x16 at least eight of the countdown headers are checked before the switch flit reaches the receiver's destriper.

Both ends record the SEQ field of the switch flit, data or null, as the agreed switch sequence number (TX_SWITCH_SEQ at the transmitter, RX_SWITCH_SEQ at the receiver). If the switch flit fails its CRC check, the receiver records the SEQ of the first trusted flit after it. Both ends raise the WIDTH_CHANGE interrupt, the transmitter when the switch flit goes onto the wire and the receiver when its destriper changes to the new width.

A receiver that misses every countdown header keeps the old width, so every later flit fails its CRC check. The CRC failure threshold then starts a retrain, and the training words settle both ends on the transmitter's new width.

Once the transmitter has stamped countdown 31, the far receiver may have placed the switch flit, so the switch flit must go onto the wire at the new width. The header of countdown 31 is chosen when the wire flit before it starts, which is the 32nd wire flit before the switch flit. A retrain trigger (section 10.1) of any kind that arises after the cycle in which that wire flit starts, up to and including the cycle in which the switch flit starts, is therefore held. The countdown runs to its end, the switch flit is sent at the new width, and the retrain then starts as in section 10.2, with the new width in the training words. An end that starts the retrain on its own triggers stamps RETRAIN into the switch flit or a later wire flit. A retrain trigger that arises after the grant and no later than the cycle in which the wire flit before countdown 31 starts abandons the change, and the transmitter trains at the old width. A link-down abandons the change at once, whatever the countdown. A held retrain delays training by at most 32 wire flits, which is far below TRAIN_TIMEOUT.

The far transmitter may hold a retrain in this way, so a receiver that starts a retrain keeps a change that it has granted until a training word of the far end's training arrives on lane 0 (the returning lanes of a widening carry training words before that). A switch flit that arrives before then is received at the new width as in a running link, with its switch sequence number and WIDTH_CHANGE. If the switch flit fails its CRC check, the first trusted flit after it can come after the retrain, and its SEQ is then recorded. The receiver then leaves the change, and the WIDTH field of the far training words sets its receive width, so both ends agree on both widths after the retrain.

The receiver keeps the change in this way whether its WIDTH_GRANT is stamped before the cycle of its retrain trigger, in that cycle or after it. A retrain does not drop the grant, so a grant that has been handed to the header stamp, or that still waits, is stamped into a wire flit if the end still sends one. A grant that the receiver decided on before the cycle of the trigger is stamped ahead of the RETRAIN message, because CONTROL requests are stamped in the order in which they arose (section 7.5), and the far transmitter receives the grant before the retrain. If the RETRAIN message or the training words arrive there no later than the cycle in which the wire flit before countdown 31 starts, the far transmitter abandons the change and trains at the old width. If they arrive later, the far transmitter holds the retrain, and the switch flit reaches the receiver at the new width ahead of the far training words, so both ends record the SEQ of that switch flit. A grant decided on in the cycle of the trigger or later is stamped after the RETRAIN message, if at all, and the far transmitter ignores it, because it has then abandoned the change or already runs its countdown. An end that joins a retrain of the far end sends no RETRAIN message, and a grant that it still sends reaches a far transmitter that has already started that retrain and ignores it. A grant still waiting when the end's flits stop is not sent, and the change ends with the far training words as above.

9 Low-power idle
================

9.1 Entry
---------

An end requests idle when IDLE_EN is 1, it is ACTIVE, and for IDLE_TIME consecutive cycles all of the following have held:

- Its replay buffer is empty (U = N), and no replay is pending.
- Its receiver has nothing missing below H and no retry request pending.
- Its TX stream offers nothing (tx_tvalid low) and the packer holds no slot.
- tx_wake is low, and no CREDIT value has changed since it was last sent.
- No width change is in progress, at its transmitter or its receiver. At the receiver a change is in progress from the WIDTH_REQ that it accepts until the switch flit, or until it drops the change (section 8.3).

The requester sends IDLE_REQ and, from that moment until the answer, sends no new data flit. It repeats IDLE_REQ every RETRY_TIMEOUT cycles while unanswered. IDLE_REQ and IDLE_ACK are carried only by null flits. To ensure this, an end stops new data flits when it decides to send either message and stamps it only after 16 consecutive wire flits without data, with its replay buffer empty, because data flits already on their way to the lanes are still sent. The request counts as outstanding from that decision.

The responder checks its conditions after processing the ACK of the header that carries IDLE_REQ. It answers IDLE_ACK when it is ACTIVE, the SEQ of that null flit equals its R, its replay buffer is empty, its receiver has nothing missing and no retry pending, no CREDIT value of its own has changed since it was last sent, no width change is in progress and its packer holds no slot. Otherwise it answers IDLE_NAK, and an end in INIT always answers IDLE_NAK. An end in WAKE, or in RETRAIN before its training completes, drops the request without an answer. Its idle state is dropped when a retrain starts (section 10.2) and it sends no flits while it trains, and an answer held until after the training could cross the requester's next repeat. The requester repeats IDLE_REQ after RETRY_TIMEOUT, and the end answers that repeat once it is ACTIVE. A responder that decides to answer IDLE_ACK sends no new data flit from that decision on, because a data flit stamped before the IDLE_ACK would reach a requester that sleeps without acknowledging it. A responder already in IDLE_ENTRY answers a repeated IDLE_REQ with IDLE_ACK again. After IDLE_NAK the requester resumes, and it may request again after another IDLE_TIME. An end that receives IDLE_REQ while its own request is outstanding and its own conditions hold treats the received request as the answer to its own and also answers IDLE_ACK.

A width change and an idle decision never overlap at one end. A change of the end's own transmit width that became due in an earlier cycle is in progress at the decision, so the end makes no request and answers IDLE_NAK. A change whose target differs only from the cycle of the decision on is refused (section 8.1). A target from SW_WIDTH is taken up once idle is no longer outstanding, and a step of AUTO_WIDTH is dropped. An end therefore has no countdown running when idle is agreed, and it sends no WIDTH_SWITCH header from its idle decision until idle is no longer outstanding. A WIDTH_REQ that arrives in the cycle of an IDLE_REQ decision is granted as usual (section 8.2), and the far end, whose change is then in progress, answers the request with IDLE_NAK.

Idle is agreed at the responder when it sends IDLE_ACK and at the requester when it receives IDLE_ACK or a crossing IDLE_REQ. From that moment each end is in IDLE_ENTRY, sends no new data flit, and sends null flits, which keep carrying ACK and CREDIT. Replays are never held. Data offered meanwhile is accepted into the packer and held. The responder repeats IDLE_ACK in its headers while it is in IDLE_ENTRY, until it puts its lanes to sleep, and a requester in IDLE_ENTRY ignores the repeats. A responder that leaves IDLE_ENTRY by a wake, a retrain or a link-down stops the repeats, and no IDLE_ACK follows its training words. A stale IDLE_ACK would otherwise reach a far end that may be asking for idle again. An end in IDLE_ENTRY also ignores IDLE_NAK. This matters when requests cross and one end has already taken the other's request as its answer. RETRY_TIMEOUT must exceed the round trip from a request to its answer (at the package channel about 60 cycles, plus up to 16 wire flits of drain at the responder), so that an IDLE_REQ is never repeated while its answer is still on the way.

9.2 Sleep
---------

An end in IDLE_ENTRY puts its transmit lanes to sleep once all of the following hold:

- At least 16 wire flits have been sent since idle was agreed, which is a full CREDIT rotation.
- Its replay buffer is empty.
- It received IDLE_ACK as the requester, or else the far end's lanes have gone quiet (phy_rx_lane_up low on every active receive lane).

The transmit lanes are disabled at the word-slot boundary where the last flit ends, so that no word follows it. Its receiver stays enabled until the far end's lanes go quiet, and it then disables its receive lanes. The end is in SLEEP when both have happened, and it raises the IDLE_ENTER interrupt. Widths and all link-layer state are kept.

A lost IDLE_ACK costs only time, because the responder keeps repeating it and stays awake until the requester is quiet. Every closing flit whose words reach the far PHY before its lanes go quiet is received (section 5.4), so a closing flit is lost only when it fails its check. A CREDIT lost in this way is repaired when the far end wakes the link (section 9.3).

9.3 Wake
--------

An end in SLEEP wakes the link on any of the following:

- The TX stream offers a beat, or the packer holds a slot.
- tx_wake is high.
- A CREDIT value has changed since it was last sent.
- phy_wake_det is high.
- RETRAIN_REQ is written.

A wake event during IDLE_ENTRY, other than phy_wake_det and RETRAIN_REQ, takes effect once SLEEP is reached. RETRAIN_REQ written in IDLE_ENTRY starts a retrain (section 10.2). The waking end raises phy_wake_req and keeps it high until it leaves WAKE. An end woken by phy_wake_det alone does not raise it. An end that leaves SLEEP waits 8 cycles in WAKE, so that its datapath clocks and memories are running. Both ends then enable the lanes of their own transmit widths, run the training sequence with LIVE = 1 and return to ACTIVE with the link-layer state kept. The wake training is the short realignment of section 5.5, which completes after 8 further sequences once both receivers are aligned and starts its count again if the far ALIGNED mark falls. The first CLASSES headers after the wake carry every class's CREDIT (section 7.5), the held data is then sent, and the IDLE_EXIT interrupt is raised. A training timeout during WAKE is a link-down.

A retrain of the far end reaches an end in SLEEP or IDLE_ENTRY as phy_wake_det, which the far end raises for its retrain (section 10.2), and as the far end's RETRAIN message and training words. An end in SLEEP wakes. An end in IDLE_ENTRY enters WAKE if phy_wake_det comes first. If a retrain trigger of section 10.1 comes first (the RETRAIN message, or a training word on an active receive lane where a flit word is expected), or in the same cycle as phy_wake_det, the end enters RETRAIN instead. An end in WAKE takes the far RETRAIN message and training words as part of its wake. Each end then trains by its own state. The woken end counts 8 sequences once both receivers are aligned, does not count a retrain in RETRAINS and raises no RETRAIN interrupt, and the retraining end counts 64. The woken end therefore returns to ACTIVE first in most cases, and sends its CREDIT headers and held data while the far end still trains (section 5.5). If the far receiver loses a lane before the far training completes, the far training words show ALIGNED falling, and the woken end starts a retrain at once and counts 64 sequences.

An end that trains from fresh state raises phy_wake_req throughout TRAIN, as after a core reset or a write of LINK_EN to 0 and back to 1. A far end in SLEEP wakes on it, finds LIVE = 0 in the training words, takes its link down (section 10.3) and trains from fresh state too.

10 Retrain and link-down
========================

10.1 Retrain triggers
---------------------

An end in INIT, ACTIVE or IDLE_ENTRY starts a retrain on any of the following:

- The CRC failures (section 11.6) counted in one window reach CRC_THRESHOLD, when it is not zero. Windows are consecutive and CRC_WINDOW cycles long. A failure counts in the window of the cycle in which it is counted in CRC_FAIL, including the last cycle of a window, and the count restarts at zero with each window. With CRC_WINDOW 0 or 1 every cycle is a window of its own, so only a CRC_THRESHOLD of 1 can be reached. Failures are counted only in INIT, ACTIVE and IDLE_ENTRY. In the other states the count and the window are held at zero, and the first window starts in the first cycle back in one of these states, for example when a retrain completes.
- No trusted header has arrived for HEALTH_TIMEOUT cycles, when it is not zero. The health timer starts with the far end's first flit after the end's last training (section 5.5). It runs only in INIT, ACTIVE and IDLE_ENTRY, and in IDLE_ENTRY only until the far end's lanes go quiet. It restarts from zero on every trusted header and whenever it stops. The legal values of HEALTH_TIMEOUT are given in section 11.3.
- In ACTIVE or IDLE_ENTRY, the far end's first flit after the end's last training has not arrived within TRAIN_TIMEOUT cycles of the entry to ACTIVE, when TRAIN_TIMEOUT is not zero (section 5.5).
- A training word arrives on an active receive lane where a flit word is expected, that is after the far end's first flit (section 5.5).
- Before the far end's first flit after the end's last training, a far training word on lane 0 with ALIGNED = 0 follows one with ALIGNED = 1 (section 5.5).
- phy_rx_lane_up falls in INIT or ACTIVE on an active receive lane, which is one of lanes 0 to Wp-1 of the far end's width (section 5.5), whether or not the far end's first flit has arrived.
- A trusted RETRAIN message arrives.
- Software writes RETRAIN_REQ.

10.2 Retrain
------------

An end that starts a retrain on its own triggers stamps RETRAIN into one wire flit, and sends training words from the flit boundary after that flit. An end in IDLE_ENTRY whose conditions for putting its transmit lanes to sleep hold (section 9.2) sends no RETRAIN. It starts training as on a far trigger and enables its transmit lanes again if they are asleep. A RETRAIN flit would follow its last closing flit on lanes that the far receiver has lost or is about to lose, so it would not be received. An end that saw the far end's training words or RETRAIN starts training at the next flit boundary without sending RETRAIN. A trigger that arises while the end's transmitter runs a countdown takes effect only after the switch flit (section 8.4). Either end raises phy_wake_req for the duration, so that a far end that is asleep wakes and joins the training. A far end in SLEEP or IDLE_ENTRY that wakes on it trains as a wake (section 9.3). An end that enters RETRAIN counts it in RETRAINS and raises the RETRAIN interrupt.

During the training sequence LIVE is 1. A far end whose words show LIVE = 0 has lost its state, and the end then takes its link down (section 10.3). When the sequence completes, every sequence number, stored flit, tracked hole and credit count is kept. Each transmitter starts a go-back walk at U, the first CLASSES headers carry every class's CREDIT, and the state returns to ACTIVE, or to INIT if the retrain began there. An idle request or agreement is dropped when the retrain starts, and so is an idle answer that has not yet been handed to the header stamp. Held data is then sent, and it can go out in the flits that precede the training words. A training timeout during a retrain is a link-down.

A retrain that completes starts another only on a trigger that arises after it has completed. A RETRAIN message or RETRAIN_REQ write that arrives during the retrain is part of it and is dropped, and so is a RETRAIN request of the end's own that is not yet stamped when its training starts. The far end's RETRAIN message is followed on the wire by its training words, so it either starts the retrain that it asks for or arrives during it, and never after that retrain completes.

10.3 Link-down
--------------

A link-down happens on a training timeout in RETRAIN or WAKE, on far-end training words with LIVE = 0 while the end's own state is live (section 5.5), on a receive framing error, and when LINK_EN is written to 0 outside DISABLED and TRAIN. A receive framing error takes the link down at once in every state from INIT to RETRAIN except SLEEP. One that arises in SLEEP takes effect when the end enters WAKE. The end raises the LINK_DOWN interrupt, counts the event in LINK_DOWNS, and returns to TRAIN with LIVE = 0 if LINK_EN is 1, or stays in DISABLED. Each part of the end then holds the state listed in the table below until the next entry to INIT.

================  ==============================================================
Part              State after a link-down
================  ==============================================================
Packer            Parser cleared. Every slot it holds, placed in a flit or not,
                  is dropped, and TX stream slots are discarded up to the next
                  tx_tsop (section 4.2). A fatal framing error is cleared.
Transmit flits    The flit under way is completed, and no other flit is sent.
                  The lanes carry their scrambler mask alone up to the
                  sequence boundary where training starts (section 5.5).
                  Flits not yet on the wire are dropped, and the SEQ of null
                  flits starts again at 0 after the training
Replay            Replay buffer, selective queue and walk emptied, N = U = 0,
                  and far headers ignored
Header stamp      Pending RETRY and CONTROL requests dropped, and the CREDIT
                  order restarts as after a reset (section 7.5)
Credits           Consumed counts, limits and returned counts reset, held
                  counts kept, CREDIT messages ignored, and tx_credits at zero
Receiver          Reorder buffer, hole tracker and both timers emptied, and
                  R = H = 0 (ACK 0x3FF)
RX stream         Beats already formed are delivered, followed by an abort
                  beat if a packet is open (section 2.3)
================  ==============================================================

Every packet accepted on the TX stream and not yet acknowledged at the link-down is lost, and the transaction layers must recover it. A training timeout in TRAIN, and the end of the wait in INIT for the far end's first flit (section 5.5), are not link-downs, because there is no state to lose. Each raises TRAIN_TIMEOUT and starts training again in TRAIN.

11 Registers
============

11.1 Access
-----------

Registers are 32 bits wide at 12-bit byte addresses. They live in the core clock domain and are reset by the core reset only. Bits not listed read zero and ignore writes. The access types are listed in the table below.

======  ========================================================================
Type    Behavior
======  ========================================================================
RW      Read and write
RO      Read only, writes are ignored
W1C     Read, and a write of 1 to a bit clears it
W1P     A write of 1 to a bit acts once, and the bit reads 0
WC      Counter: read, and a write of any value clears it to zero
======  ========================================================================

11.2 Map
--------

The registers are listed in the table below. Reset values in hexadecimal depend on the parameters where noted.

=====  ===============  ======  ==========  ====================================
Addr   Name             Access  Reset       Content
=====  ===============  ======  ==========  ====================================
0x000  ID               RO      4A4A0100    Block identifier and version
0x004  PARAMS           RO      note 1      LANES, DEPTH and CLASSES
0x010  CTRL             RW      note 2      Link enable, width and idle control
0x014  CMD              W1P     00000000    Retrain request and counter clear
0x018  INT_STATUS       W1C     00000000    Interrupt status
0x01C  INT_ENABLE       RW      00000000    Interrupt enable
0x020  CREDIT_ADV0      RW      000003FC    Advertised credits of class 0
0x024  CREDIT_ADV1      RW      note 3      Advertised credits of class 1
0x028  CREDIT_ADV2      RW      note 3      Advertised credits of class 2
0x02C  CREDIT_ADV3      RW      note 3      Advertised credits of class 3
0x030  RETRY_TIMEOUT    RW      00000100    Hole timer and CONTROL repeat
0x034  GOBACK_TIMEOUT   RW      00000400    Go-back timer
0x038  HEALTH_TIMEOUT   RW      00001000    Link-health timeout
0x03C  TRAIN_TIMEOUT    RW      00010000    Training timeout
0x040  IDLE_TIME        RW      00000800    Quiet time before an idle request
0x044  CRC_WINDOW       RW      00004000    CRC failure window
0x048  CRC_THRESHOLD    RW      00000040    CRC failures per window for retrain
0x04C  WIDTH_THRESH     RW      000060E0    Automatic width thresholds
0x100  LINK_STATUS      RO      00000000    Link state, widths, peer DEPTH
0x104  SWITCH_SEQ       RO      00000000    Agreed switch sequence numbers
0x108  TX_SEQ           RO      00000000    Transmitter N and U
0x10C  RX_SEQ           RO      000003FF    Receiver ACK and H
0x110  CREDIT_HELD0     RO      00000000    Held credits of class 0
0x114  CREDIT_HELD1     RO      00000000    Held credits of class 1
0x118  CREDIT_HELD2     RO      00000000    Held credits of class 2
0x11C  CREDIT_HELD3     RO      00000000    Held credits of class 3
0x120  LANE_FAULT       W1C     00000000    Receive lane faults
0x200  event counters   WC      00000000    Section 11.6
0x300  activity         WC      00000000    Section 11.7
       counters
=====  ===============  ======  ==========  ====================================

Note 1: PARAMS holds LANES in bits 4:0, DEPTH in bits 16:8 and CLASSES in bits 22:20 (00410010 for the default build). Note 2: CTRL resets to LINK_EN = 1 with SW_WIDTH equal to the code of LANES (00000401 at LANES = 16). Note 3: 000003FC for a class below CLASSES, and zero otherwise. The registers of a class at or above CLASSES read zero and ignore writes.

11.3 Control registers
----------------------

The fields of CTRL and CMD are listed in the table below.

========  =====  ===========  ==================================================
Register  Bits   Field        Meaning
========  =====  ===========  ==================================================
CTRL      0      LINK_EN      1 trains and runs the link, 0 takes it down and
                              disables every lane
CTRL      1      AUTO_WIDTH   1 chooses the transmit width from the load
                              (section 8.1)
CTRL      2      IDLE_EN      1 allows this end to request idle. An end always
                              answers requests from the far end.
CTRL      10:8   SW_WIDTH     Target transmit width code when AUTO_WIDTH is 0,
                              and the width of link training. Code 0 acts as
                              x2 and codes above LANES act as LANES.
CMD       0      RETRAIN_REQ  Start a retrain in INIT, ACTIVE or IDLE_ENTRY,
                              or wake from SLEEP
CMD       1      CNT_CLEAR    Clear every event and activity counter in the same
                              cycle
========  =====  ===========  ==================================================

The configuration registers are listed in the table below. Timers count core clock cycles, and a new value is used from the next time the timer is loaded. A field for which 0 acts as 1 still reads back the value written.

==============  =====  =========================================================
Register        Bits   Meaning
==============  =====  =========================================================
CREDIT_ADVc     9:0    Credits advertised for class c, 0 to 1,020. A write above
                       1,020 stores 1,020. Used at the next link-up.
RETRY_TIMEOUT   15:0   Hole timer (section 7.4) and CONTROL repeat interval
                       (section 7.5). 0 acts as 1. It must exceed the round
                       trip of a CONTROL request and its answer, or answers
                       are sent twice.
GOBACK_TIMEOUT  15:0   Go-back timer (section 7.4). 0 acts as 1. It must exceed
                       twice RETRY_TIMEOUT plus the retry loop, or go-backs
                       preempt selective retries.
HEALTH_TIMEOUT  19:0   Cycles without a trusted header before a retrain
                       (section 10.1). 0 disables the check. The legal values
                       are 0 and 256 to 1,048,575, and 1 to 255 act as 256.
                       The lower bound keeps the check well above the gap
                       between trusted headers at x2 and the receive latency
                       of the far end's first flit. In idle entry the value
                       must also exceed the time that the PHY takes to lower
                       phy_rx_lane_up after the far end stops its lanes, or
                       the entry ends in a retrain.
TRAIN_TIMEOUT   19:0   Limit on a training sequence, on the wait for the far
                       end's first flit after a training, on the grant of a
                       width change and on the alignment of returning lanes.
                       0 disables the limit.
IDLE_TIME       19:0   Quiet cycles before an idle request (section 9.1)
CRC_WINDOW      19:0   Length of a CRC failure window. 0 acts as 1.
CRC_THRESHOLD   7:0    CRC failures in one window that start a retrain. 0
                       disables the check. In idle entry it must also exceed
                       the flits that fail their check between the far end
                       stopping its lanes and phy_rx_lane_up falling, or the
                       entry ends in a retrain.
WIDTH_THRESH    7:0    UP, load above which the width steps up, in 1/256 of
                       the current capacity
WIDTH_THRESH    15:8   DOWN, load below which the width steps down
==============  =====  =========================================================

11.4 Status registers
---------------------

The status fields are listed in the table below. Width codes are those of section 3.3, where 0 means that the direction has not trained yet.

============  =====  ==========  ================================================
Register      Bits   Field       Meaning
============  =====  ==========  ================================================
LINK_STATUS   2:0    LINK_STATE  State code of section 6.1
LINK_STATUS   6:4    TX_WIDTH    Current transmit width, 0 in DISABLED and TRAIN
LINK_STATUS   10:8   RX_WIDTH    Far end's width, from its first flit up to a
                                 link-down
LINK_STATUS   13:12  PEER_DEPTH  DEPTH code of the far end's last training word
                                 before its first flit
LINK_STATUS   16     TX_FATAL    The packer stopped on a fatal framing error
LINK_STATUS   17     WIDTH_BUSY  A width change of the transmitter is in progress
SWITCH_SEQ    9:0    TX_SWITCH   SEQ of the last switch flit sent
SWITCH_SEQ    25:16  RX_SWITCH   SEQ of the last switch flit received
TX_SEQ        9:0    NEXT        N, the next new sequence number
TX_SEQ        25:16  OLDEST      U, the oldest unacknowledged sequence number
RX_SEQ        9:0    ACK         R - 1, the ACK that is sent
RX_SEQ        25:16  HIGH        H
CREDIT_HELDc  10:0   HELD        Held count of class c (section 4.4)
LANE_FAULT    15:0   FAULT       Bit l is set when receive lane l finds a
                                 training word with another lane number, or its
                                 deskew delay falls outside 0 to 8 words
                                 (section 5.4). The bit stays set until software
                                 writes 1 to it, and a fault in the cycle of that
                                 write wins. Bits at and above LANES read zero.
============  =====  ==========  ================================================

LANE_FAULT serves lane repair outside the block. A bit that is set again after it has been cleared, while the link keeps training or retraining, points at a miswired or badly skewed lane. LANE_FAULT raises no interrupt, and CNT_CLEAR does not clear it.

11.5 Interrupts
---------------

INT_STATUS and INT_ENABLE share the bit layout listed in the table below. A status bit is set by its event and stays set until software clears it.

===  ==============  ===========================================================
Bit  Name            Event
===  ==============  ===========================================================
0    LINK_UP         INIT to ACTIVE
1    LINK_DOWN       A link-down (section 10.3)
2    TRAIN_TIMEOUT   A training timeout in TRAIN, or no far first flit within
                     TRAIN_TIMEOUT in INIT (section 5.5)
3    RETRAIN         A retrain started
4    WIDTH_CHANGE    A switch flit sent or received
5    WIDTH_FAIL      A width change abandoned without a grant (section 8.3)
6    TX_FRAMING      A fatal framing error on the TX stream
7    RX_FRAMING      A framing error in released flits
8    PROTOCOL        Invalid ACK, CREDIT above the limit, data flit beyond the
                     reorder window, credit release above the held count, or
                     held count above the advertised total (section 4.4)
9    UNCORRECTABLE   An uncorrectable flit
10   CRC_FAIL        A flit failed its CRC check or was uncorrectable
11   GO_BACK         A go-back walk started at this transmitter, also one with
                     nothing left to resend
12   IDLE_ENTER      SLEEP reached
13   IDLE_EXIT       WAKE completed
===  ==============  ===========================================================

11.6 Event counters
-------------------

Event counters are 32 bits and saturate at 0xFFFFFFFF. Each one is cleared by a write of any value to it or by CNT_CLEAR. A transmitted flit is counted when its first word slot is put on the wire, so a flit that LINK_EN = 0 cuts part way through is counted. They are listed in the table below.

=====  ==============  =============================================================
Addr   Name            Counts
=====  ==============  =============================================================
0x200  FLITS_TX        Data flits put on the wire, new and replayed
0x204  FLITS_RX        Data flits that passed their CRC check, duplicates and flits
                       beyond the reorder window included
0x208  CORRECTED       Corrected symbols, one per corrected codeword, 0 to 2 per flit,
                       uncorrectable flits included
0x20C  UNCORRECTABLE   Flits with at least one uncorrectable codeword
0x210  CRC_FAIL        Flits discarded as untrusted: failed CRC check or uncorrectable
0x214  DUPLICATE       Data flits discarded as duplicates
0x218  REPLAYED        Data flits put on the wire as replays
0x21C  GO_BACK         Go-back walks started by this transmitter, including those
                       after a retrain and those with nothing left to resend
0x220  RETRAINS        Retrains entered
0x224  RETRY_REQ       RETRY messages stamped by this end, selective and go-back
0x228  NULLS_TX        Null flits put on the wire
0x22C  LINK_DOWNS      Link-down events
0x230  DROPPED         Flits dropped by lane receive before the FEC decoder, because a
                       word came from a lane that was not ready or was a training word
                       (section 5.4)
0x234  GO_BACK_REQ     Go-back requests of this receiver (section 7.4), one for each
                       RETRY with g = 1 that it queues, merged triggers counted once
=====  ==============  =============================================================

11.7 Activity counters
----------------------

Activity counters are 32 bits and wrap, so software measures an interval as the difference of two reads. Each one is cleared by a write of any value to it or by CNT_CLEAR. CYCLES counts every core clock cycle out of reset, WINDOW_FULL the cycles in which the transmit window is full, and each other counter counts the cycles in which one enable of the block is asserted. An engine stage enable is asserted only in a cycle in which that stage takes a flit that needs it. On transmit that is a data flit, new or replayed. On receive the FEC stages take every flit that is not a clean null, and the CRC stages every flit that is neither a clean null nor uncorrectable. A bank enable is asserted in a cycle in which the bank is read or written. The counters are listed in the table below.

==============  ============  ==================================================
Addr            Name          Enable counted
==============  ============  ==================================================
0x300           CYCLES        Every cycle
0x304 to 0x30C  TX_CRC0 to    Stages 0, 1 and 2 of the transmit CRC engine
                TX_CRC2
0x310           TX_RS         Transmit RS encoder
0x314           RX_SYN        Receive syndrome stage
0x318           RX_COR        Receive locate and correct stage
0x31C to 0x324  RX_CRC0 to    Stages 0, 1 and 2 of the receive CRC engine
                RX_CRC2
0x328           WINDOW_FULL   Transmit window full, d(N, U) equal to the window
                              (section 7.2), so no new data flit can be issued
0x340 + 4b      REPLAY_BANKb  Replay bank b, b below DEPTH/64, which holds the
                              sequence numbers whose value modulo DEPTH lies in
                              64b to 64b + 63
0x360 + 4b      ROB_BANKb     Reorder bank b, b below the larger of 2 and
                              DEPTH/64, which is rows 64 x (b div 2) to
                              64 x (b div 2) + 63 of the half selected by
                              b mod 2 (SEQ bit 0)
==============  ============  ==================================================

Counters of banks that do not exist read zero. Stated power figures are each activity counter divided by CYCLES over the same interval.

12 Resets
=========

Each clock domain has its own reset. Both resets assert asynchronously and release on a clean edge of their own clock, and every flop of the block resets synchronously to that released signal. The core domain leaves reset in the second core_clk cycle after core_rst_n rises. core_clk must run while core_rst_n is low, for at least two cycles before it rises.

A core reset alone returns every core register, counter and piece of link state to its reset value. While it lasts, tx_tready, rx_tvalid, phy_tx_lane_en, phy_rx_lane_en, phy_wake_req, irq and tx_credits are low, the PHY inputs, rx_credit_release and tx_wake are ignored, and every APB access completes with apb_pslverr high, reads zero and has no effect. The far end sees the lanes stop, starts a retrain, finds LIVE = 0 in this end's training words and takes its link down. A far end that is asleep is woken by the phy_wake_req that this end raises in TRAIN, and it then finds LIVE = 0 and takes its link down in the same way. The held credit counts are cleared, so the transaction layer of this end must discard the packets it still holds from the link (section 4.4). In the first core cycle after the reset ends the registers accept APB accesses, so an access that starts then completes normally, with extra wait states. With LINK_EN at its reset value of 1 the link starts training. The TX stream accepts nothing until the link reaches ACTIVE.

An APB reset alone resets the APB slave and its side of the clock crossing and leaves the link and every register unchanged. An access in flight is abandoned. A write whose request had already reached the core domain takes effect, and one that had not does not, so software must read back a register written across an APB reset. apb_pready is low during the reset, and an access that starts in the first APB cycle after it ends completes normally.

No port accepts a transfer while the logic behind it is in reset: the TX stream and the PHY receive path by core reset, the RX stream by core reset (rx_tvalid low) and the register port by either reset, as stated above.

13 Concurrent requests
======================

Where two requests meet on one resource in the same cycle, the outcome is as listed in the table below. Where the table says that the order is free, either outcome is correct and the reference model must accept both.

========================  ====================================  ================================
Resource                  Requests                              Outcome
========================  ====================================  ================================
Replay bank               New-flit write and replay read in     The read goes first, and the new
                          the same bank                         flit waits one cycle. Different
                                                                banks proceed together.
Replay entry              ACK frees an entry that a replay is   The replay may still be sent, and
                          reading                               the receiver discards it
Replay walk               Selective request for an entry that   Merged, and the walk sends the
                          the walk has not yet read             entry once
Replay read               Selective request for an entry        Queued again, and the entry is
                          already read and waiting to be sent   sent twice
Reorder half              Write and release read in the same    The release goes first and the
                          half                                  write waits in the skid of its
                                                                half, with no visible effect
Reorder entry             A flit arrives for a stored sequence  The stored copy is kept and the
                                                                arrival is a duplicate
MSG field                 Several messages due                  Priority of section 7.5
Header                    ACK and RETRY in one header           ACK is processed first, and the
                                                                RETRY is processed even if the
                                                                ACK is invalid
Hole                      Fill and timer expiry                 The fill wins, and no request is
                                                                sent
Go-back timer             Fill of a missing sequence and        The fill wins, the timer is
                          timer expiry                          loaded again and no go-back is
                                                                requested
Hole tracker              Fill and go-back request              The go-back is still sent
Go-back request           Second trigger before the first is    Merged, one RETRY is sent
                          stamped
INT_STATUS bit            Hardware set and software clear       The bit stays set
Counter                   Increment and clear (write or         The counter is zero afterwards,
                          CNT_CLEAR)                            and that cycle's event is lost
Counter                   Increment at 0xFFFFFFFF               Event counters stay,
                                                                activity counters wrap to zero
Control registers         Software write while in use           CTRL and timers apply from the
                                                                next use, CREDIT_ADV from the
                                                                next link-up
SW_WIDTH                  Write during a width change           The new target is taken after
                                                                the switch
Held count                Delivery and release of one class     Both apply, and the release is
                                                                checked against the held count
                                                                plus the delivery
Credits of one class      Packet consumes and CREDIT arrives    Both apply, and tx_credits shows
                                                                the sum in the next cycle
Credits                   Release on receive and consume on     Separate counters, both apply
                          transmit
Held count                Release and link-down                 The release applies, and the
                                                                held count is kept
Idle handshake            IDLE_REQ crosses IDLE_REQ             Section 9.1, each takes the
                                                                other's request as the answer
Idle handshake            IDLE_REQ meets a pending retry        The responder answers IDLE_NAK
Idle and width            IDLE_REQ crosses WIDTH_REQ            Width proceeds, idle is refused
Idle and width            Idle decision (IDLE_REQ or IDLE_ACK)  The idle decision stands. The
                          and a new width target in the same    change is refused, and it is
                          cycle                                 made after idle for SW_WIDTH
                                                                and dropped for AUTO_WIDTH
Idle and width            Width change due one cycle before     The change starts, and the end
                          an idle decision                      neither requests idle nor answers
                                                                IDLE_ACK
Width switch              Countdown and RETRY requests          One RETRY may replace one
                                                                countdown header, and any other
                                                                waits for the countdown end
Width switch              Countdown and a go-back walk          Independent, both proceed
Width switch              Retrain trigger after the grant and   The change is abandoned, and the
                          before countdown 31                   end trains at the old width
Width switch              Retrain trigger from countdown 31     The retrain is held until the
                          to the switch flit                    switch flit, sent at the new
                                                                width (section 8.4)
Sleep                     phy_wake_det in IDLE_ENTRY before     The end goes to WAKE
                          any retrain trigger
Sleep                     Retrain trigger in IDLE_ENTRY before  The end goes to RETRAIN
                          or with phy_wake_det                  (section 9.3)
APB                       Access during core reset              apb_pslverr, no effect
========================  ====================================  ================================

14 Stated limits
================

The 256-entry window covers the round trip of the package channel with a wide margin. At a 400 ns round trip a lost flit holds the window base for about two round trips, roughly 400 flit times, so the transmitter stalls at window full for about 150 flit times per lost flit. With one flit in 1,000 failing its CRC check, goodput then falls to about 87% of the error-free figure. This is a limit of the 256-flit window, and the figure is measured and reported beside the targets. WINDOW_FULL divided by CYCLES gives the share of cycles stalled at window full.

Other limits of this version are as follows:

- A credit class advertises at most 1,020 credits, enough for one class to run at full rate over about 272 flits of round trip.
- Each codeword corrects one symbol. There is no spare-lane repair, so a dead lane inside the trained width leads to a link-down.
- Packets accepted on the TX stream and not acknowledged when the link goes down are lost.
- Both ends must be built with the same LANES and CLASSES.

15 Status of this version
=========================

Every link state of section 6.1 is built, with every retrain trigger of section 10.1, every link-down of section 10.3, the width changes of section 8 and the low-power idle of section 9.
