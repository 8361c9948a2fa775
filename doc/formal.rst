=============================
Juja-DLL Formal Proofs
=============================

1 Design
========

The proofs run on SymbiYosys with Yosys and its built-in read_slang frontend.
Each proof has a harness and a ``.sby`` file in ``dv/formal``. The harness
instantiates one unit at a small size, drives every input freely except for
the rules of the environment it states as assumptions, and holds reset in
the first step. A reference written from the Juja-DLL Interface
Specification runs beside the unit, and each property compares the unit with
that reference.

Yosys takes immediate assertions and single-expression properties only, so
each harness property is written as an immediate assertion. The same
property is written as a concurrent assertion in the unit's bound checker
(``rtl/**/*_chk.sv``), where it runs in every Verilator test that builds the
unit.

``make formal`` runs every ``.sby`` file of ``dv/formal`` through
``scripts/formal.py``, two at a time by default (``FORMAL_JOBS``), each under
a wall-clock limit of 900 s (``FORMAL_LIMIT``). A proof passes only when sby
reports PASS. A failed, undecided, timed-out or broken run fails the target,
and every proof's log is kept in ``build/formal``.

The proofs run on one global clock, except the APB crossing, which runs
with two free clocks (``multiclock on``). On one global clock a gated flop
loads on every step, so the harnesses replace ``jj_clock_gate`` with an open
gate (``dv/formal/jj_clock_gate_open.sv``). The gate enables are proved as
properties of their own and by the unit checkers in simulation.

2 Results
=========

The proofs and their results are listed in the table below. The run times
are the wall-clock times of one ``make formal`` with two jobs on the shared
build machine, at a load average near 9 on 8 cores. The whole run took
162 s of wall-clock time and 341 s of processor time. The FEC decoder rows
were run on their own and were not decided. They are kept in
``dv/formal/undecided``, outside ``make formal``, so that the target runs
only the proofs that close.

==============  ==========================  ===============  ================  =======  ========
Proof           Unit and size               Engine           Method            Result   Time
==============  ==========================  ===============  ================  =======  ========
crc_pipe        jj_crc_pipe, zero span      smtbmc yices     k-induction, 5    PASS     59 s
                and 125 single-bit spans
rs_enc          jj_rs_enc, zero span and    smtbmc yices     k-induction, 3    PASS     37 s
                every single-bit span
fec_dec         jj_fec_dec, single symbol   smtbmc yices     k-induction, 3    TIMEOUT  900 s
                errors
fec_outcome     jj_fec_dec, every           smtbmc yices     bounded, 5        TIMEOUT  see text
                syndrome pair
credit_mgr      jj_credit_mgr, CLASSES 2    smtbmc bitwuzla  k-induction, 3    PASS     31 s
retry_ctrl      jj_retry_ctrl, DEPTH 64     smtbmc bitwuzla  k-induction, 4    PASS     10 s
apb_cdc         jj_apb_cdc, STAGES 2,       abc pdr          PDR               PASS     162 s
                two free clocks
==============  ==========================  ===============  ================  =======  ========

The concurrent assertions that carry the same properties in the bound
checkers are listed in the table below.

==============  =================  =====================================================
Proof           Checker            Assertions
==============  =================  =====================================================
crc_pipe        jj_crc_pipe_chk    crc_matches, gate_open_on_load, stages_follow
rs_enc          jj_rs_enc_chk      parity_matches, gate_open_on_load
fec_dec,        jj_fec_dec_chk     outcome_flags, outcome_flit (simulation only)
fec_outcome
credit_mgr      jj_credit_mgr_chk  avail_is_limit_less_consumed, consumed_within_limit,
                                   no_credit_before_grant, held_follows,
                                   returned_follows_release
retry_ctrl      jj_retry_ctrl_chk  window_bound, new_within_window, read_live,
                                   go_back_reaches_owed
apb_cdc         jj_apb_cdc_chk     ready_in_access, one_access_per_transfer,
                                   read_data_returned, access_fields
==============  =================  =====================================================

3 Properties
============

3.1 CRC pipeline
----------------

The reference is the CRC-64 register of the Interface Specification,
section 3.4, stepped one bit at a time with the polynomial
0x42F0E1EBA9EA3693. It is evaluated at elaboration and must reproduce the
catalogue check value 0x62EC59E3F1A4F00A for "123456789". At elaboration
the harness also compares every entry of the design's row table (64 rows of
1,952 bits) and its zero-span value with the reference, so a wrong table
entry stops the build. This comparison is complete.

The solver then proves that out_crc, whenever out_valid is high, equals the
zero-span value XORed with the table rows selected by the span that entered
three cycles earlier, and that each stage gate is open whenever its stage
loads. The span is either zero or a single set bit at a symbolic position,
held for the whole trace. The position is any bit of the first 61-bit
segment, or the first or last bit of any of the 32 segments, so every
segment and every group of the tree is reached. The network is made of AND
gates with constants and XOR gates only, so it is affine in the span. A
position anywhere in the span, and a free span, left the solver undecided
within the time limit, so the remaining 1,830 single-bit spans are covered
by the unit tests and by the concurrent assertion ``crc_matches`` only.

3.2 RS encoder
--------------

The reference is the parity register of g(x) = x^2 + 3x + 2 over GF(2^8)
with field polynomial 0x11D (section 3.5), fed one symbol at a time at
elaboration. Every entry of the design's parity table (32 rows of 2,016
bits) is compared with it at elaboration, which is complete. The solver
proves that the parity leaves one cycle after its span and that the data
bits pass unchanged, for a zero span or one set bit at any symbolic position
of the 2,016 bits, and that the stage gate is open on every load.

3.3 FEC decoder
---------------

The FEC decoder has no proof in this version. At elaboration, the field
tables and the syndrome table (32 rows of 2,048 bits) are compared with the
field stepped one bit at a time and with S0 = c(1) and S1 = c(2) as section
3.5 defines them, and this comparison passes. The harness
(``dv/formal/fec_dec_prove.sv``) uses the zero codeword, which is sufficient
because the decoder output is the received flit XORed with a correction
that depends only on the syndromes, and the syndromes are linear in the
flit. It has two stimuli, each with its own ``.sby`` file:

- fec_dec: one symbol error of any value, zero included, at any symbolic
  symbol of either codeword. The output must be the codeword, the error
  counted as corrected in its own codeword only, and the flit never flagged
  uncorrectable. A zero value covers a clean flit.
- fec_outcome: free bytes in the four parity symbols. Symbols 126 and 127
  of a codeword give S0 = a + b and S1 = 2a + b, so every pair of
  syndromes of both codewords is reached. The corrected and uncorrectable
  flags and the output flit must follow the syndrome table of section 3.5.

The k-induction of fec_dec did not close within 900 s, and its base case
up to step 2 does not yet reach a decoded flit. For fec_outcome the
induction step did not close within 5 minutes, and a bounded check to depth
5 had not finished the first step with a decoded flit (step 3) after 8
minutes. Both are run with ``cd dv/formal/undecided && sby -f NAME.sby``.
The same outcome table runs in simulation as ``outcome_flags`` and
``outcome_flit`` in the decoder checker.

3.4 Credit manager
------------------

The harness runs two classes with the transmit and receive counters of the
Interface Specification, section 4.4, as 16-bit counters that wrap. The
packer is assumed to consume no more than tx_credits shows, which its own
checker asserts. The properties are the following:

- The available credits equal the limit less the consumed count, and the
  limit never exceeds the consumed count by more than 1,020, so nothing is
  sent past the granted credits of a class.
- No credit is available before the first CREDIT of a class.
- The held count follows deliveries and releases, and the CREDIT value sent
  is the returned count divided by four, modulo 256.

A CREDIT that would lift the available credits above 1,020 is checked
against the credits available before the consumption of the same cycle,
because the design does so.

3.5 Retry controller
--------------------

The harness runs DEPTH 64 with free peer headers, link-down, retrain, takes
and sleep. The properties are the following:

- The window never exceeds DEPTH, and a new flit is written only while the
  window is below DEPTH, so no unacknowledged entry is overwritten.
- Every replay read, from the selective queue or the go-back walk, names an
  entry between the oldest unacknowledged and the next sequence number.
- A watched entry at a symbolic sequence number that lies between U and N at
  a go-back or retrain stays ahead of the walk until it is read for replay,
  acknowledged or the link goes down. Because the walk moves one entry per
  read and only skips entries freed by an ACK, every entry of the window is
  resent.

The go-back trigger and the read are taken from the controller's own
decode (restart, read_issue and read_seq). The replay RAM is not part of
this proof.

3.6 APB crossing
----------------

The harness runs the APB and core clocks freely and holds both resets at
their start only. The APB master keeps its transfer stable until PREADY.
The properties are the following:

- PREADY is high only in the access phase.
- A transfer that completes without error made exactly one core access, and
  no access is made ahead of its transfer.
- A read returns the data of its core access.
- A core access carries the address, data and direction of the transfer.

4 Not proved
============

The following items of the verification plan have no proof in this version.
They remain covered by the unit and top-level simulations only.

- The FEC decoder (section 3.3).
- The replay buffer with its RAM banks.
- The reorder buffer at DEPTH 64 (release in sequence order, never twice,
  never past a hole, progress when the hole is filled).
- The CRC pipeline for a single set bit outside the positions of section
  3.1, and any span with more than one set bit beyond the argument of
  linearity.
- The clock-gate enables of the FEC engine, the lane datapaths and the
  datapath sleep, which are covered by the unit checkers in simulation.
