=====================================
Juja-DLL Protocol Models
=====================================

1 Design
========

The link protocol is checked with two Murphi models run by rumur
(``make model``). The message model (``model/jj_link.m``) covers the headers
exchanged by two ends over a lossy in-order channel. The pipeline model
(``model/jj_rxpipe.m``) covers the RX checker and the reorder buffer cycle by
cycle, because that pipeline reads the hole and release state and writes it
back later. Both use 4-bit sequence numbers. A message that a state does not
expect is an error, and timers expire nondeterministically whenever the
condition that arms them holds.

``model/run.sh`` builds each checked variant from one model file by setting
its constants, compiles the verifier with ``gcc -O2 -mcx16``, runs it on one
thread under a five-minute limit and fails on any error or unfinished run.
A variant named *plan* replaces a rule with the reading that was first
planned or that the Juja-DLL Interface Specification states, and two credit
variants set a total out of range. These must fail with the named property,
so the models keep showing every case that a rule of section 6 answers.

2 Message model
===============

End A sends data and end B receives it. Both ends send headers, so B's ACK,
RETRY and CREDIT reach A, and both ends run INIT, idle and the control
handshakes. A flit removed from the channel stands for a flit that fails its
CRC, so it still counts as a wire flit for the width countdown. Packets leave
A's transaction layer in order, so the packet at the head waits for its
credits and the next packet is chosen only when it has been sent.

The constants below set the size. The design values are given beside them.

==================  ==========  ===========================================
Constant            Model       Design
==================  ==========  ===========================================
SEQ_MOD             16          1,024
DEPTH (window)      2           64 to 256
HOLES               1           4
CHAN_DEPTH          1           about 16 flits at the package channel
CREDIT_UNIT         2           4
CREDIT_MOD          4           256
ADVERTISED          2 to 8      67 to 1,020 (limit unit x (mod - 1))
PKT_MAX             1 or 2      64 credits
COUNTDOWN           2           31
==================  ==========  ===========================================

The model covers selective retry with a second request on the hole timer,
go-back-N on a gap that needs more trackers than are free and on a second
timeout, the go-back timer, cumulative ACK in every header, the cumulative
CREDIT counter with its modulo wrap, INIT_DONE requests and answers, idle
entry with crossing requests, closing flits, sleep and wake, and width
request, grant and switch with a retrain when the receiver misses the
countdown. A core reset of either end is covered once per run.

Three abstractions keep the model small. A CONTROL request is repeated only
when neither the request nor its answer is in flight, which stands for a
repeat interval longer than the request-to-answer round trip. An end that
has agreed idle sends its closing CREDIT before it repeats IDLE_ACK, which
stands for the rule that a CREDIT goes into every run of 16 headers. A
CREDIT is sent whenever no other message is due.

Every state is rotated so that A's oldest unacknowledged sequence and the
last credit value A has seen are zero. The rules are modular in both, so the
rotation hides no case and divides the state count by about 64. Fields that
have no meaning in a state are undefined: empty channel places, freed replay
and reorder entries, the go-back walk pointer outside a walk, the countdowns
outside a width switch and the arguments of messages that carry none. A
link-up restarts the packet numbers, because a link-down empties every place
that holds a packet.

The checked properties are listed in the table below.

=====================================  ==========================================
Property                               Form
=====================================  ==========================================
Exactly-once in-order delivery         Packet identity checked at every release
Replay entry freed only after ACK      Assertion on every freed entry
Credits bounded                        Conservation invariant, 0 to advertised
Counter wrap unambiguous               Assertion on every CREDIT taken
Idle only with every ack crossed       Invariant on the sleeping states
Freedom from deadlock                  Liveness: link drains, both ends up,
                                       largest packet can be sent
=====================================  ==========================================

3 Pipeline model
================

One rule firing is one core clock cycle. The three CRC stages read no
shared state, so they are folded into the arrival. Each cycle takes an idle
cycle, a bad flit, a null or a data flit anywhere in the sender's window,
together with the stream ready and whether the sender has seen the exported
ACK. The cycle drains the stream output stage, lands the read data, issues a
release read of an even and odd pair from registered state, runs the
sequence check and the hole tracker, decides the bypass, and writes the
reorder halves with older skid entries first. Hole timers expire
nondeterministically and request go-back, which drops every tracker.

The sizes are DEPTH 4, HOLES 2, a write skid of 2 (1 in a second run) and
an output stage of 2.

4 Variants and cuts
===================

Each variant of the message model switches on the parts that its purpose
needs and no more. The variants that must pass are listed in the table
below.

=================  ======  =====  ==========  =======  ==================================
Variant            Window  Holes  Advertised  PKT_MAX  Parts switched on
=================  ======  =====  ==========  =======  ==================================
link_retry         2       1      none        1        Loss and retry
link_width         2       1      none        1        Loss, retry and width
link_credit        2       1      6           1        Loss, retry and credits
link_min_credit    2       1      3           2        Loss, retry and credits
link_power         2       1      none        1        Loss, retry and idle
link_power_credit  2       1      4           1        Loss, retry, credits and idle
link_restart       2       1      4           1        Loss, retry, credits and one
                                                       core reset
=================  ======  =====  ==========  =======  ==================================

The variants check the following, and leave out what is listed with each.

- link_retry checks selective retry, go-back and the go-back timer.
- link_width checks the width request, grant, countdown and the retrain on a
  missed countdown. It leaves out credits and idle, so a width change is
  never checked against an idle handshake.
- link_credit checks the counters at the largest total, 6 credits, which is
  unit x (mod - 1). Packets cost one credit, so a packet of more than one
  credit is checked only in link_min_credit.
- link_min_credit checks that the smallest total, PKT_MAX + unit - 1, always
  lets the largest packet go.
- link_power checks idle entry, crossing requests, the closing flits, sleep
  and wake, with retries in flight, and the rules of rows S4 and S6 of the
  Juja-DLL Design Review. It leaves out credits and width.
- link_power_credit checks idle with credit returns, a class that runs out
  of credits before idle, and the wake on a changed credit value (row R2).
  Its total is 4 credits instead of 6, so the largest total is not checked
  together with idle, and width is left out. With a total of 6 it finished
  in 207 s with 4,307,169 states, too close to the limit on a shared
  machine.
- link_restart checks the restart credit rule of row S5 with held packets
  at either end's reset. It leaves out idle and width, and its total is 4
  credits.

Every variant leaves out a window of more than 2 and a second tracker, so
two holes are never tracked at once. A run of link_retry with a window of 4
and two trackers was stopped unfinished after 280 s, with 6,670,000 states
explored and about 575,000 still queued, and it is not run. The channel
holds one flit each way. Idle and width never run together, and neither do
credits and width.

The models also leave out the following:

- Data from B to A. The reverse direction runs the same rules, and the idle
  conditions are checked on both ends' state.
- More than one credit class, and the rotation of 16 headers.
- The packer close rule, framing after link-down, lane alignment, FEC and
  the training sequence itself. Training is an atomic exchange that flushes
  both channels.
- Timer lengths. A timer may expire at any time its condition holds, which
  covers every length except a CONTROL repeat shorter than the round trip.

5 Runs
======

The measured runs of ``make model`` are listed in the table below with the
state count and time on one core. Every failure in the table is the
expected one, and for a failing variant the state count is the part explored
up to the error. The whole target took 11 minutes, including the compiles.

====================  =============================================  ==========  ======
Variant               Result                                         States      Time
====================  =============================================  ==========  ======
link_retry            pass                                               63,466     3 s
link_width            pass                                            1,543,632    66 s
link_credit           pass                                            1,599,753    76 s
link_min_credit       pass                                              825,760    38 s
link_power            pass                                              170,389     7 s
link_power_credit     pass                                            1,587,457    76 s
link_restart          pass                                            1,211,390    56 s
plan_gap_timer        fails "link drains"                                57,768     2 s
plan_idle_hold        fails "sleeping end"                                2,676     0 s
plan_answer_hold      fails "sleeping end"                                1,876     0 s
plan_cross_nak        fails "data flit after the idle handshake"        110,001     2 s
plan_repeat_wait      fails "IDLE_ACK in unexpected state"                3,524     0 s
plan_idle_answer      fails "training cannot wake"                        1,527     0 s
plan_ctrl_repeat      fails "link drains"                                15,280     1 s
plan_restart          fails "credits conserved"                             288     0 s
below_min_credit      fails "link drains"                               220,166    10 s
above_max_credit      fails "link drains"                                   175     0 s
rxpipe                pass                                                  928     1 s
plan_rxpipe_bypass    fails "delivery out of order"                          21     0 s
rxpipe_skid_one       pass                                                  928     0 s
====================  =============================================  ==========  ======

No variant has been removed from ``make model``.

6 Rules
=======

Each rule below is checked by the models and is stated in the section of
the Juja-DLL Interface Specification named by its number. Where the models
differ from the specification or settle a point that it leaves open, the
rule says so.

4.4. At link-up the returned count of each class starts at the advertised
total less the held count. A core reset of an end makes its own transaction
layer discard every held packet.

4.4. The advertised total of a class is at most 4 x 255 and at least the
credits of the largest packet plus 3. At the model's scale a total of
unit x mod wraps the first grant to zero (above_max_credit), and a
total below the largest packet plus unit - 1 can leave the largest packet
waiting for credits for good (below_min_credit).

6.2. An end sends INIT_DONE with argument 0 once it has heard every class,
and repeats it while it stays in INIT. It is up once it has heard every
class and received INIT_DONE with either argument. An end that is up answers
INIT_DONE with argument 0 by INIT_DONE with argument 1. Data flits are sent
only by an end that is up.

7.2. A selective request for a sequence outside the window is ignored. A
go-back received during a walk restarts the walk at the new U.

7.3. A null whose SEQ is above H opens holes up to SEQ - 1 exactly as a data
flit does, and leaves H at SEQ.

7.3. The pipeline model settles the bypass as follows. Release issues its
reads from registered state, and the ACK advances when a release read is
issued or a flit bypasses. The occupancy bit of a reorder slot is set at the
sequence check, so a duplicate of a flit that is still in the write skid is
discarded. A flit bypasses only when it is in order, no slot is occupied,
the write skid is empty, no release read is in flight, the output stage is
empty and the stream is ready. A pair read is issued only when the output
stage is empty, and a write skid of one flit then never overflows.

7.4. A gap that needs more trackers than are free requests go-back-N and
tracks none of its new holes. A go-back request drops every tracker, and a
hole whose second timer expires requests go-back. H and the stored flits are
kept, and the go-back timer requests go-back again while a sequence below H
is missing.

7.5. A CONTROL request is repeated until it is answered or no longer
needed, and an answer is sent once per request. The model repeats a request
only after its answer could have arrived, which assumes that RETRY_TIMEOUT
exceeds the request-to-answer round trip. The specification does not state
that limit. A shorter repeat lets a requester resume on IDLE_NAK and then
receive an IDLE_ACK for its repeat, while the peer has agreed idle
(plan_repeat_wait).

8.4. The receiver counts every wire flit against the WIDTH_SWITCH countdown,
including flits that fail the CRC. A receiver that misses every countdown
header fails the following flits and retrains, training settles both ends on
the width in the training words, and the transmitter replays from U.

9.1. The requester sends no new data flit from its IDLE_REQ until the
answer. An end that receives IDLE_REQ while its own request is outstanding
and its own conditions hold takes it as the answer to its own request and
also answers IDLE_ACK. An end whose conditions fail answers IDLE_NAK.

9.1. An end in IDLE_ENTRY ignores IDLE_NAK. The specification leaves this
open. It arises when requests cross and only one end's conditions hold, and
an end that resumed on it would send data into a peer that has agreed idle
(plan_cross_nak).

9.1. The responder sends no new data flit from the moment it decides to
answer IDLE_ACK. The specification agrees idle at the responder only when
IDLE_ACK is sent. The model shows that a data flit issued in between can
carry the IDLE_ACK, and the requester then puts its lanes to sleep before
that flit is acknowledged (plan_answer_hold). The model keeps its own rule.

9.1. An end that is not up answers IDLE_REQ with IDLE_NAK. The
specification implies this, because only ACTIVE leads to IDLE_ENTRY, but
does not state it.

9.2. The responder repeats IDLE_ACK and puts its transmit lanes to sleep only
after the requester's lanes have gone quiet. The requester sleeps after its
closing rotation. An end whose request crossed the peer's one sleeps once it
holds the peer's IDLE_ACK or the peer's lanes have gone quiet. Each end
sleeps only with an empty replay buffer, so held data wakes the link.

9.3. After a wake the first header of each end carries CREDIT, until every
class has been sent, and a changed credit value wakes the link.

7 Findings
==========

The findings of the models are listed in the table below. Each has a test
case in ``dv/tests/cases``, named after the model and case. Rows 1 to 6
were found against the rules as first planned, and rows 7 to 9 against the
Juja-DLL Interface Specification.

===  =========================================  =========  ==============================
No.  Failing case                               Rule       Test case
===  =========================================  =========  ==============================
1    Flit lost again in a go-back walk has no   7.4        model_goback_untracked_loss
     tracker and is never requested
2    Data sent behind IDLE_REQ is stranded      9.1        model_idle_data_after_request
     when both ends sleep
3    Lost IDLE_ACK leaves one end asleep, the   9.2        model_idle_ack_lost
     other trains and the link goes down
4    Restart grants credits for space still     4.4        model_restart_credit
     held by old packets
5    Lost INIT_DONE or WIDTH_REQ is never       6.2, 7.5   model_control_request_lost
     repeated
6    Bypass overtakes a release read in flight  7.3        model_rx_bypass_read_in_flight
7    Data flit issued before IDLE_ACK is        9.1        model_idle_answer_data
     stamped is not acknowledged at sleep
8    End that took a crossing request as its    9.1        model_idle_cross_refused
     answer resumes on the peer's IDLE_NAK
9    IDLE_REQ repeated before its answer        7.5        model_idle_repeat_early
     arrives gets IDLE_NAK, then IDLE_ACK
===  =========================================  =========  ==============================
