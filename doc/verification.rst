Verification
============

The top-level testbench drives ``sj_top`` through its ports only and checks
it against a transaction-level reference model written from the interface
specification. The harness is C++ around the Verilator model and is built
once per build (``make build/top_small/Vtb``). One binary holds every test,
and ``+test=<name>`` selects one. Each test runs on a fixed seed, which
``+seed=<n>`` overrides. ``make test`` runs the list in ``dv/top/tests.mk``.

Testbench
---------

The harness is a set of cycle-based agents that run together in every
clock cycle.

.. list-table::
   :header-rows: 1

   * - Agent
     - Job
   * - ingress drivers
     - one per direction, send chunks of 1 to 4096 bytes with random gaps,
       junk in the unused bytes of the last beat, and optional framing faults
   * - descriptor driver
     - posts descriptors in order and holds one back until its context is
       free, which is one cycle after the ``io_end`` beat of the previous I/O
   * - egress receivers
     - one per direction, with ``tready`` always high, random or in bursts
   * - scoreboard
     - compares every egress beat with the model: data, ``tlast``, context,
       byte count, error flag, ``io_end``, chunk order and zeros past the end
       of the chunk. The data of an I/O that meets a command is judged by the
       rule below
   * - APB master
     - APB4 accesses with random ``pprot``, checks ``pslverr`` and that
       every access has exactly one wait state (``pready`` low in the first
       access cycle and high in the second, where ``prdata`` is sampled)
   * - root of trust
     - drives ``rot_kek`` and ``rot_kek_valid``
   * - watchdog
     - fails a test when no port moves for 20000 cycles while work is
       pending

The model (``dv/model``) is told about every handshake in the order the
ports see them. A descriptor is taken at its handshake and a chunk at its
first beat, and the model returns the egress chunk that the chunk must
produce. OpenSSL supplies every expected value: XTS-AES-128 and -256 over
the unit, sliced to the blocks the chunk completes, and AES key wrap for the
staging registers. Whole blocks come from a run over the unit up to the last
block needed. A stealing pair comes from a run over the whole unit at its
true length when the chunk that completes the tail arrives. Blocks before a
mid-unit start are zeros in these runs, which changes no block the I/O
carries. Register reads are compared under a mask that
leaves out fields whose timing the specification does not fix (busy bits,
slot generations, which must only change when the model says so).

A new I/O is posted on a context only after its previous I/O has left, so
the streams and the descriptors keep one global order. A test that needs a
command in flight (a load aborted by a zeroize, a load into a closing slot)
accepts each outcome the specification allows and prints which one it saw.

Commands that meet traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~

Slot and namespace commands may be given while their data is in flight, and
then which blocks they reach depends on the cycle. The scoreboard keeps a
record of every accepted I/O (its descriptor, the namespace entry it was
accepted under, every ingress byte with the cycle of its beat and every
egress byte with its cycle, beat and error flag) and of every command with
the cycle of its ``SLOT_CMD`` or ``NS_CMD`` write and the cycle of the read
that first showed it finished. Each key loaded into a slot is kept as one
version of that slot.

An I/O is exposed to a command when the command is a load or zeroize of a
slot that one of its units resolves to, or a commit or disable of its
namespace, and the command was written before the I/O's last egress beat
and finished no more than 64 cycles before its descriptor handshake. The
margin covers descriptor intake, which reads the namespace before the
handshake. Byte counts, ``tlast``, ``io_end``, context and chunk order of an
exposed I/O are still compared with the model beat by beat. Its data and
error flags are judged when its ``io_end`` beat is accepted, piece by piece
in stream order, where a piece is a block or a whole stealing pair:

- every piece is either its correct output under one key version of its
  slot (computed with OpenSSL over the unit) or zeros with the error flag
  on every beat that holds it, and the error flag is set on exactly the
  beats that hold a failed byte;
- once a piece has failed, every later piece of the I/O fails;
- the correct pieces of one unit use one key version, and a later unit never
  uses an older version of the same slot than an earlier unit;
- a piece that is correct under a version never has its last ingress beat
  after the read that showed that version's zeroize done, so without a
  reload every such piece must fail;
- the first failed piece left egress no earlier than the write of a command
  that can fail it, and when only a namespace command can, it is the first
  piece of its unit in the I/O;
- when the descriptor was accepted before a disable or commit of its
  namespace was written, a unit whose first piece came in after that
  command finished must fail from that piece;
- the context's code is 13 when the failure can come from a load or zeroize,
  12 or 1 when it can come from a namespace command, and the code held
  before the I/O when there was one.

A descriptor whose checks can meet a disable or commit of its namespace
has two possible outcomes. Its checks start between the cycle it first
appears on the port and its handshake, and the command changes the entry
between its write and the read that showed it done, so every entry that
could have held in that span counts. A disabled or broken entry gives a
failed descriptor that holds no block, and an entry with a tail gives a
running I/O that follows the stealing rule. Where the two give different
byte counts, each ingress chunk gets one count per outcome, and an outcome
is dropped as soon as an egress chunk, its ``io_end`` or the chunk order
does not fit it. An egress chunk that fits neither fails the test. A failed
descriptor must leave every byte as zeros with the error flag and code 1.
The soak tests send such descriptors and print how many met a command.

An I/O that no command reaches is compared exactly with the model, as
before, so commands on other slots and namespaces, register reads and error
clears must leave it untouched. After an exposed I/O the testbench sets the
model's code for the context to one the rule allows, and
``check_ctx_codes`` reads every ``CTX_STATE`` once the traffic has drained.
The zeroize tests measure the acknowledgement from the cycle of the
``SLOT_CMD`` write to the first cycle ``irq`` is high with only the
zeroize-done interrupt enabled, and check that no ``ZERO_STATUS`` read more
than 96 cycles after the write shows busy.
In ``zeroize_in_flight`` each round waits until a chunk of the zeroized
slot starts to leave an egress port with its error flag low, and the
zeroize write completes 3 to 8 cycles after that first beat (one cycle
later in each round), so the rest of the chunk has read the key and is
still in flight when the write lands.
On both builds every zeroize in ``zeroize_in_flight`` was acknowledged 41
cycles after the write, with egress always ready and with random
backpressure, and correct pieces of the zeroized slot left egress after
every write.

The latency tests count from the cycle in which the ingress beat with a
block's last byte is accepted to the cycle in which the egress beat with its
last byte is accepted, which gives one figure per block in either build.
``latency`` still compares beat ``k`` of an egress
chunk with beat ``k`` of its ingress chunk, which holds because its chunks
are whole blocks and leave nothing open. The harness keeps the two cycles
of every byte of an I/O (``byte_timing``). A block whose unit no earlier
chunk started is not measured, because its tweak is made while the chunk
streams and the limit holds only with the tweak ready.

Every mismatch stops the test with the direction, context, chunk number,
beat, and the expected and seen values. ``+keep_going`` prints each
mismatch and carries on, and ``+trace`` prints every descriptor and chunk.

Test plan
---------

.. list-table::
   :header-rows: 1

   * - Feature or case
     - Test
     - Cover points
   * - XTS-AES-128 and -256 encryption and decryption
     - ``basic_enc``, ``basic_dec``
     - both key sizes with 512-byte and 4 KiB units, chunks of one unit
       and of many units
   * - decryption of an encryption
     - ``roundtrip``
     - 24 I/Os on rotation and linear scopes, random units and chunking
   * - chunks ending on any byte, carry records, egress byte count
     - ``chunk_any_byte``
     - chunk ends on all 16 offsets of a block and every offset of a beat,
       1-byte chunks, 4095 plus 1
   * - interleaved contexts and record forwarding
     - ``interleave``
     - X-Y-X with a 1-byte and a 32-byte Y, X-Y-Z-X, a unit whose first
       block completes in a later chunk, 160 random I/Os on 64 contexts
   * - first beat right after the descriptor
     - ``first_beat_after_desc``
     - first beat accepted in the cycle after the handshake, in both
       directions and with a mid-unit start
   * - new I/O after open bytes
     - ``new_io_after_carry``
     - after an overrun, after a failed I/O, after a reset with open bytes
   * - short units
     - ``short_units``
     - 4 KiB chunks of 16-byte and 32-byte units, a slot change at every
       unit
   * - linear and rotation scopes
     - ``scopes``
     - linear boundaries, rotation with m = 3 up to N = 2^64 - 1, every m
       from 1 to 16, a unit past the last N (11), running off N = 2^64 - 1
       (15)
   * - namespace commit checks
     - ``scopes``
     - results 1 to 7, the 2^36 and 2^44 limits exactly met and exceeded,
       16 MiB units
   * - descriptor checks and refusals
     - ``errors``, ``scopes``, ``cts_errors``
     - codes 1 to 5, the three refusal causes, ``DESC_ERR`` keeping the
       first refusal
   * - idle, wrong-direction and out-of-range chunks
     - ``errors``
     - codes 7 and 8, ``GLOBAL_ERR``, the running I/O continuing
   * - overrun
     - ``errors``, ``new_io_after_carry``
     - code 9 with held bytes
   * - chunk after the last chunk of an I/O
     - ``chunk_after_last``
     - both directions, the whole I/O in one chunk and at once a chunk of 1
       to 512 bytes for the same context, on the I/O's own port (7) and on
       the other port (8), with egress held so that the ``io_end`` beat
       waits and ``CTX_STATE`` read as busy, and once with a 4 KiB I/O and
       egress running. The context then runs a clean I/O
   * - framing faults
     - ``errors``
     - byte counts 0 and 4097, early ``tlast``, missing ``tlast``, context
       and byte count changing inside a chunk, both directions
   * - namespace rewritten with an I/O in flight
     - ``recommit_in_flight``
     - recommit between units, inside a unit and before any data (12),
       disable between units (1), both directions
   * - key load and unwrap
     - ``key_load``
     - RFC 3394, section 4.6 vector, load results 1 to 8, ``PSLVERR`` before
       ``km_ready`` and while a load runs, staging registers reading zero
   * - zeroize
     - ``zeroize_traffic``, ``key_load``
     - done within 96 cycles under full traffic with AES-128 and AES-256
       contexts alternating, a slot zeroized between two units (13), a load
       aborted by a zeroize
   * - zeroize of a slot in use
     - ``zeroize_in_flight``
     - both directions busy on the zeroized slot, AES-128 and AES-256
       contexts alternating every chunk, egress always ready and then random,
       acknowledgement under 96 cycles, correct pieces of the slot leaving
       after the write, every failure coded 13
   * - zeroize and reload of a slot in use
     - ``zeroize_reload_traffic``
     - reload right after the zeroize on linear and rotation scopes, I/Os
       paused across the reload that move to the new key or fail
   * - namespace disabled and committed again under traffic
     - ``ns_toggle_traffic``
     - disable and recommit at random cycles, both directions, linear and
       rotation, codes 12 and 1
   * - commands beside traffic
     - ``commands_beside_traffic``
     - loads and zeroizes of other slots, commands on other namespaces,
       status reads, error clears, a chunk for an idle context, with every
       I/O compared exactly
   * - random soak
     - ``soak_1`` to ``soak_3``, ``soak``
     - unit sizes of 16 to 8192 bytes including ones that are not whole
       blocks, random start units and blocks, chunks of 1 to 4096 bytes, up to
       every context, both key sizes, random gaps and backpressure, zeroize
       and reload, namespace toggles and other commands at random cycles
   * - key clearing
     - ``key_clear`` (the build with every signal public)
     - no 32-bit word of a slot's ``K``, ``K_T``, reverse material or any of
       their round keys in any signal after its zeroize, with no traffic
       after the zeroize and with another slot's traffic running, nor of a
       refused key or of the KEK round keys after a refused or aborted
       load. The same scan finds the words while traffic runs and before
       the zeroize.
   * - reset
     - ``reset_mid_traffic``
     - reset in mid-traffic, between the APB setup and access phases and
       during a key load, a beat on both ingress ports, a descriptor and an
       APB read in the first cycle after reset
   * - transfers in the first cycle after reset
     - ``first_cycle_after_reset``
     - a descriptor (code 1, accepted no earlier than five cycles later), a
       beat on both ingress ports (code 7, or ``GLOBAL_ERR`` for a context at
       or above ``NumCtx``) and the setup phase of an APB access in the
       first cycle, after an idle and a busy engine, with a write of
       ``IRQ_ENABLE``, a read of ``STATUS`` (``km_ready`` still low), a
       ``SLOT_CMD`` write (``PSLVERR``) and a read of ``ID``
   * - random initial state
     - ``random_start``
     - every status register, slot, namespace and context clean after
       reset, carry records of every context
   * - register map and interrupt
     - ``regs``
     - every strobe pattern, reserved bits, ``PSLVERR`` cases, W1C bits,
       ``irq`` against ``IRQ_STATUS`` and ``IRQ_ENABLE``
   * - throughput
     - ``throughput_small``, ``throughput_large_4k``,
       ``throughput_large_512``
     - both directions busy, 512-byte chunks, 4 KiB I/Os (eight 512-byte
       units, or one 4 KiB unit in ``throughput_large_4k``), figure printed
   * - throughput of one-unit I/Os
     - ``throughput_short_io``
     - both directions busy, one 512-byte unit in one chunk per I/O, 64
       contexts round robin, random slots, egress always ready, figure
       printed, no target
   * - latency
     - ``latency``
     - 4 KiB units and both key sizes, one direction at a time, 512-byte
       chunks each sent after the last has drained, first and later beats
       of a chunk, figure printed
   * - latency in units other than 4 KiB
     - ``latency_units``
     - 520-, 100- and 4104-byte units in both directions, a chunk inside a
       unit, one from inside a block and one into the next unit, each after
       a warm-up chunk and 300 idle cycles, every block the limit holds,
       worst figure per case and number of blocks checked
   * - latency beside a unit start
     - ``latency_shared``
     - 4 KiB units, a chunk inside a unit streaming while the other
       direction sends a chunk into its next unit, in both directions, and
       a chunk into its own next unit in each direction, worst figure per
       case and number of blocks checked
   * - latency of a chunk right behind a short chunk of a unit with a tail
     - ``latency_after_short``
     - in both directions, a chunk of 8, 16, 24, 32, 48 or 64 bytes inside
       a 520-byte unit, or one of 500 bytes into the next unit, then at once
       on the same port a 64-byte chunk of an I/O in 4 KiB units, both
       I/Os started earlier and idle for 300 cycles, worst figure per case
       and number of blocks checked
   * - alpha jump
     - ``alpha_jump``
     - random j in 512-byte and 4 KiB units, j = 2^20 - 1
   * - reference model
     - ``model_selftest``
     - IEEE 1619 XTS-AES-128 vector 2, RFC 3394 section 4.6, a second XTS
       built from AES-ECB, commit checks, error accounting
   * - reference model with stealing
     - ``model_selftest_stealing``
     - IEEE 1619 vectors 15 and 18, 120 I/Os against a stealing XTS built
       from AES-ECB with random unit sizes, chunks and starting blocks, the
       520-byte examples of the egress byte count, codes 2, 3 and 5, pair
       failures, commit of unit sizes that are not a multiple of 16
   * - units with a tail
     - ``cts_units``
     - units of 17, 31, 520, 4095 and 4097 bytes, both key sizes and
       directions, random chunks, each tail in its own chunk, each tail
       with the next unit's blocks, one unit and several units a chunk
   * - every tail length
     - ``cts_tails``
     - tails of 1 to 15 bytes, a start at the held block alone and into the
       next unit, a mid-unit start that ends at the tail, chunks of 1 to 40
       bytes
   * - held blocks across contexts
     - ``cts_interleave``
     - each tail after chunks of 63 other contexts, in the large build all
       256 contexts waiting for a tail at once, 120 random tailed I/Os on 64
       contexts with mid-unit starts
   * - decryption of an encryption with stealing
     - ``cts_roundtrip``
     - 30 I/Os of 520-, 4095- and 23-byte units at random N and starting
       blocks, chunked differently for the two passes
   * - stealing errors
     - ``cts_errors``
     - code 3 for a start at a tail, an end after a held block and an end
       inside a tail, codes 2 and 5, all with the byte count of a failed
       descriptor, a slot zeroized between a held block and its tail (13), a
       namespace disabled there, overrun with a held block, a framing fault
       in a tail's beat, a clean I/O on the context afterwards
   * - framing fault between a held block and its tail
     - ``bad_chunk_in_steal``
     - small build only, both directions, 520- and 40-byte units, two-unit
       I/Os whose first chunk ends right after the held block, then a
       one-beat chunk with a byte count of 0 or 4097, or a chunk carrying the
       tail with ``tlast`` on its first beat, then the rest of the I/O, each
       also with a one-unit I/O of another context in between. The egress
       byte counts are worked out from the egress table and the stealing
       rule and compared with what the port showed, every chunk from the
       fault on must be zeros with the error flag on every beat, the code
       must be 10, the other context must run clean, and a three-unit I/O on
       the same context afterwards must run clean
   * - egress buffer with tailed units
     - ``cts_long_run``
     - 300 units of 520 bytes in each direction against a slow egress, so
       that the 80-entry egress buffer fills, then both directions idle
   * - throughput with tails
     - ``cts_throughput``
     - 520-byte units in 520-byte chunks, both directions busy, figure
       printed, no target
   * - pieces of tailed units ahead of their egress header
     - ``cts_header_stall``
     - 96 I/Os of two 520- or 100-byte units on 32 contexts in both
       directions, chunks of 16 or 32 bytes, egress closed for 1500 cycles
       four times, so that egress's header queue fills before its buffer
       and later chunks' pieces arrive before their late header
   * - tailed units against a stalled egress
     - ``cts_stall_release``
     - egress stalled for 100 to 1500 cycles at a time and released for
       single cycles, then ready 5% of cycles, units of 520, 31, 4097 and
       24 bytes on both directions, half of the I/Os cut at every held block
   * - tailed units whose key changes at every unit under egress bursts
     - ``cts_key_contention``
     - four rounds of tailed I/Os on 48 contexts (96 in the large build) in
       both directions, tails of 1 to 15 bytes each arriving in a later chunk
       than its held block, rotation and linear scopes that move to another
       slot at every unit (mostly of the other key size) and differ between
       neighbouring contexts, egress closed for 400 to 1500 cycles at a time
       so that the ingress stalls, a load and a zeroize of unused slots beside
       the traffic, and two I/Os a round whose slot is zeroized after the
       blocks ahead of their held block have left and before their tail is
       sent. Those must leave the earlier blocks correct and zeros with the
       error flag from the held block on, with code 13
   * - select registers read back
     - ``select_readback``
     - ``NS_SEL``, ``SLOT_SEL`` and ``CTX_SEL`` written and their state
       register read in the next transfer, the select moving every time,
       namespaces with different epochs, slots with different generations
       and sizes, contexts idle, busy in either direction or holding codes 7
       and 8, also with traffic running on other contexts
   * - status while a command runs
     - ``status_polling``
     - ``NS_STATE``, ``SLOT_STATE`` and the command status registers polled
       through commits, disables, loads and zeroizes, with and without
       reads of other namespaces and slots in between
   * - descriptor at the completion of a namespace command
     - ``desc_meets_command``
     - descriptors presented from 45 cycles before to 5 cycles after a
       disable or a commit of their namespace completes, each cycle from
       one before to one after hit, recommits that change the unit size,
       units of 512, 4096, 520 and 31 bytes
   * - tweak set-up at full rate
     - ``tweak_rate``
     - 16-byte and 32-byte units and 512-byte units in chunks of one block
       or one beat, round robin over 48 contexts (128 in the large build)
       on both directions, egress ready 70% and 30% of cycles, ingress
       gaps, one-block I/Os
   * - zeroize at full tweak rate
     - ``zeroize_short_units``
     - zeroize and reload of one of five slots (six rounds, four in the
       large build) while one-block and one-beat chunks of 16-byte rotation
       units and 32-byte linear units of 48 contexts (64 in the large
       build) run on both directions, I/Os taken in while the slot is empty
   * - key commands that meet each other
     - ``key_commands_meet``
     - load and zeroize of one slot in both orders, load and load of one slot
       and of two slots, and load and zeroize of two slots. The second
       ``SLOT_CMD`` write completes 3 to 14 cycles after the first (3 is back
       to back, the least one APB port allows), from 8 cycles before to 6
       after the first command's done interrupt, and at a quarter, half and
       three quarters of that command. The first load is good (both key
       sizes), fails in the unwrap (integrity, ``K`` equal to ``K_T``) or is
       refused by its checks (wrong size, occupied slot, ``rot_kek_valid``
       low, and in the small build a slot at ``NumSlots``), and three load
       pairs follow a settled refusal of the same slot. Where a load meets a
       zeroize of its slot, the expected result is the one the outcome table
       of the interface specification's "Key slots" section gives for the
       command cycles the test drove. ``E`` is ``L + 1`` for a load refused
       by its checks and ``Z + 1`` for a load aborted by the zeroize, and
       otherwise it is taken from a run of the same load alone. The closing
       window of a zeroize comes from its own done interrupt, which the test
       first checks against ``ZERO_STATUS`` and ``SLOT_STATE`` reads placed
       on single cycles. The register file checks a write against the busy
       bits in its first access cycle, the cycle whose status a read
       returns, so a second load must get ``PSLVERR`` when its write
       completes in ``E + 2`` or earlier and must be taken from ``E + 3`` on.
       After a first load refused by its checks that means ``PSLVERR`` only
       for a write 3 cycles after the first. The status reads before and
       after the second write are checked too. They must show the first
       load busy exactly up to ``E + 1``, a taken second load busy, and a
       zeroized slot closing exactly in its window. Every first load must
       show done in ``IRQ_STATUS`` in ``E + 2``, and a zeroize must show
       done within 96 cycles. ``rot_kek_valid``
       falls or rises from 3 cycles before to 3 cycles after a load's command
       cycle and in mid-load, and the result follows its value in the cycle
       after the command cycle. ``rot_kek`` holds a wrong value while
       ``rot_kek_valid`` is low, except in the first low cycle after a fall.
       The staging registers and ``KEY_LEN`` are rewritten from the first
       write after ``SLOT_CMD``. Slot commands come in the first cycle after
       reset and back to back at the first access after ``km_ready``. The
       registers must match the model of the expected outcome, so
       ``ZERO_STATUS`` done must stay set across the loads that follow a
       zeroize. A valid slot must then encrypt a unit as OpenSSL does with
       the model's key, and an empty slot must fail it with code 13
   * - ``rot_kek_valid`` at key commands that meet
     - ``key_commands_kek``
     - a zeroize of a valid slot met by a load of the same slot, with
       ``rot_kek_valid`` low through the pair at the offsets of
       ``key_commands_meet``, or falling or rising in one cycle from
       ``L - 1`` to ``L + 3`` at nine offsets from back to back to past the
       end of the closing window. A load that sees ``rot_kek_valid`` low in ``L + 1`` must end
       with 6 also while the slot is closing, because that check comes
       first, and one that sees it high must end with 5 while the slot is
       closing and with 1 after. A good XTS-AES-128 load is then met by a
       zeroize of its slot at the offsets of ``key_commands_meet``, with
       ``rot_kek_valid`` falling or rising in ``L + 1`` or ``L + 2``. Low in
       ``L + 1`` must give 6 at every offset. High must give 7 when the
       zeroize comes before ``E`` and 1 from ``E`` on, with the zeroize
       emptying the slot again, so a fall after the checks must neither
       stop the load nor change its done cycle. The model gives the
       expected result from the value of ``rot_kek_valid`` in ``L + 1``

Units that are not whole blocks are covered by the stealing tests above and
by the soak tests, which draw unit sizes of 16 to 8192 bytes by default
(``+tails=0`` keeps every unit a whole number of blocks). The large build
runs a subset of the tests: the data tests, errors, ``chunk_after_last``,
the three latency tests, its two throughput tests and
``throughput_short_io``, every stealing test, the command tests, the reset
tests (``reset_mid_traffic``, ``first_cycle_after_reset``,
``first_beat_after_desc``), two soak seeds, the six tests from
``cts_stall_release`` to ``zeroize_short_units`` in the table above, and
``regs``, ``scopes``, ``recommit_in_flight``, ``key_load``,
``zeroize_traffic``, ``loads_in_flight``, ``alpha_jump``,
``new_io_after_carry``, ``random_start``, ``cts_reset_held`` and
``key_commands_kek``. ``key_commands_meet`` passed on the large build when
run by hand on the present RTL (51,159 checks). It is left out of
``make test`` because it takes 5 to 8 minutes there without coverage, too
close to the 10-minute limit of a test in the coverage run.
``dv/known_issues.txt`` names the tests that are expected to fail and why.

``make soak`` runs the ``soak`` test on both builds for each seed in
``SOAK_SEEDS`` with a budget of ``SOAK_CYCLES`` cycles (2,000,000 by default,
after which the traffic drains), and passes ``SOAK_ARGS`` through, for example
``SOAK_ARGS=+tails=0``. The fixed seeds in ``make test`` (``soak_1`` to
``soak_3``) run 150,000 cycles each.

Assertions
----------

``rtl/chk/sj_top_chk.sv`` is bound into ``sj_top`` and sees only its ports.
The egress rules are written once in ``sj_top_out_chk``, which it places twice
(``u_enc_out_chk`` and ``u_dec_out_chk``), so a failure of ``out_stable`` on the
decrypt port is reported as ``u_top_chk.u_dec_out_chk.out_stable``.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``quiet_in_reset``
     - in reset no ``tready``, ``desc_ready``, ``pready``, egress
       ``tvalid`` or ``irq``
   * - ``ready_after_reset``
     - both ingress ports ready in the first cycle after reset
   * - ``apb_one_wait``
     - ``pready`` low in the first cycle of every access phase
   * - ``apb_ready_second``
     - ``pready`` high in the second cycle of every access phase
   * - ``out_stable``
     - egress beat and sideband held while stalled
   * - ``out_bytes_range``
     - egress byte count from 1 to 4127
   * - ``out_side_constant``
     - context, byte count and ``io_end`` constant over a chunk
   * - ``out_last_on_count``
     - ``tlast`` exactly on the beat the byte count calls for
   * - ``out_tail_zero``
     - bytes past the end of the last beat are zero
   * - ``out_error_zero``
     - every later beat of a chunk after a beat with the error flag carries
       the flag and is zero
   * - ``first_error_zero`` (``sj_top_fail_chk``)
     - the first beat of a chunk with the error flag is zero from the start
       of its last piece, or whole once an earlier chunk of the I/O failed,
       with the piece layout followed from the descriptor and the namespace
       commits seen on APB
   * - ``failed_io_flagged`` (``sj_top_fail_chk``)
     - every chunk of an I/O after a failed one carries the error flag

Cover points
------------

Every cover point is a ``cover property`` in a checker bound into the
design, and ``make coverage`` fails when one is never hit in any test of
either build.

Data path
~~~~~~~~~

The data path covers sit in three checkers. ``sj_cover_data_chk`` is bound
into ``sj_top`` and watches the interfaces between its units: chunk headers
and plan segments from the context unit, pieces leaving the sequencers, the
steal record reads of ``sj_cts``, first tweak requests, error reports and
the egress ports. ``sj_cover_lane_chk`` is bound into every data lane
(``sj_aes_lane``, with the lane's ``Decrypt`` choosing its ``enc_`` or
``dec_`` covers) and ``sj_cover_scope_chk`` into the scope resolver.

Verilator merges the covers of a generate loop into one point, so a range
of values has one cover per value, for example ``enc_tail_1`` to
``enc_tail_15``. The ``enc_`` and ``dec_`` covers are the same event in the
write and the read direction. A cover point is counted over every
instance of its checker, and the lane module has no lane number, so in the
large build a ``sj_cover_lane_chk`` cover shows that one of the direction's
two lanes saw the event. The key size covers ``lane0_*`` and ``lane1_*`` of
``sj_cover_data_chk`` are taken at the lane inputs in ``sj_top`` and tell the
lanes apart. ``lane1_*`` exists in the large build only.

An error cover counts a failed egress beat under the code last reported for
its context, which is the code of the I/O that the beat belongs to. Code 6
has no cover because nothing in the design reports it.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
     - Checker
     - Test that hits it
   * - ``enc_tail_1`` to ``enc_tail_15``, ``dec_tail_1`` to ``dec_tail_15``
     - a tail of that many bytes leaves its lane unfailed
     - ``sj_cover_data_chk``
     - ``cts_tails``
   * - ``enc_tail_own_chunk``, ``dec_tail_own_chunk``
     - a chunk that holds nothing but a tail, its held block in an earlier
       chunk
     - ``sj_cover_data_chk``
     - ``cts_units``, ``cts_tails``
   * - ``enc_tail_after_other``, ``dec_tail_after_other``
     - a tail whose held block came in an earlier chunk, right after a
       chunk of another context
     - ``sj_cover_data_chk``
     - ``cts_interleave``
   * - ``enc_tail_forwarded``, ``dec_tail_forwarded``
     - a tail finds its held block in the steal record's write buffer or in
       the write of the same cycle
     - ``sj_cover_data_chk``
     - ``cts_units``, ``cts_tails``
   * - ``chunk_end_0`` to ``chunk_end_15``
     - a chunk of a running I/O ends that many bytes into a block or tail
       and leaves them for the next chunk, in either direction
     - ``sj_cover_data_chk``
     - ``chunk_any_byte``
   * - ``chunk_shortest_seen``, ``chunk_longest_seen``
     - a chunk of 1 byte, of 4096 bytes
     - ``sj_cover_data_chk``
     - ``chunk_any_byte``, ``basic_enc``
   * - ``tail_into_next_unit``
     - a chunk completes a tail and goes on into the next unit
     - ``sj_cover_data_chk``
     - ``cts_units``
   * - ``first_block_zero``, ``first_block_mid``, ``first_block_last``
     - an I/O that passed its checks starts at ``j = 0``, at ``j`` inside
       the unit, at ``j = 2^20 - 1``
     - ``sj_cover_data_chk``
     - ``basic_enc`` (0), ``cts_tails`` (inside), ``alpha_jump`` (2^20 - 1,
       small build)
   * - ``enc_error_c``, ``dec_error_c`` for ``c`` in 1 to 5, 7 to 13 and 15
     - a failed egress beat of a context whose code is ``c``
     - ``sj_cover_data_chk``
     - ``cts_errors`` (1, 2, 3, 5, 9, 10, 13), ``errors`` (4, 7, 8, 10),
       ``ns_toggle_traffic`` (12), ``scopes`` (11 and 15, small build)
   * - ``enc_lane_aes128``, ``enc_lane_aes256``, ``dec_lane_aes128``,
       ``dec_lane_aes256``
     - a data block enters a lane with a 128-bit or 256-bit key
     - ``sj_cover_lane_chk``
     - ``basic_enc``, ``basic_dec``
   * - ``lane0_enc_aes128`` to ``lane1_dec_aes256``
     - a data block enters lane 0 or 1 of a direction with a 128-bit or
       256-bit key
     - ``sj_cover_data_chk``
     - ``basic_enc``, ``basic_dec`` (lane 1 in the large build)
   * - ``enc_lane_key_change``, ``dec_lane_key_change``
     - two data blocks in consecutive cycles of one lane with different
       keys
     - ``sj_cover_lane_chk``
     - ``cts_units``, ``interleave``
   * - ``rotate_m_1`` to ``rotate_m_16``
     - a unit resolves without failure in a rotation scope of that modulus
     - ``sj_cover_scope_chk``
     - ``scopes`` (small build)
   * - ``linear_first_unit_of_key``, ``linear_last_unit_of_key``
     - a unit resolves without failure at the first or the last unit of a
       linear key, inside the namespace's range and with ``s`` above 0
     - ``sj_cover_scope_chk``
     - ``scopes``, ``roundtrip``
   * - ``unit_at_top``
     - unit ``N = 2^64 - 1`` resolves without failure
     - ``sj_cover_scope_chk``
     - ``scopes`` (small build)

Control
~~~~~~~

The control cover points sit in three checkers: ``sj_cover_ctrl_chk``, bound
into ``sj_top``, ``sj_cover_ctrl_seq_chk``, bound into every ``sj_xts_seq``,
and ``sj_cover_ctrl_lane_chk``, bound into every ``sj_lane_ctl``. A slot has
data in flight when a sequencer or the tweak generator read its key, or the
head of a tweak queue held a unit of it, in the last 36 cycles
(``ZeroizeDrain``). The queue heads are needed because a unit that fails on
an empty slot reads no key in the sequencer. A namespace has data in flight
while one of its accepted I/Os has had an ingress beat and its context has
not been freed. A load counts when its slot had data in flight in any cycle
from the command to the result, and a namespace command counts in the cycle
its result is given.

The reset points look at the last cycle before ``rst_n`` falls, so they carry
no ``disable iff``. Verilator merges every instance of a cover property in a
generate loop into one point, so each value has a property of its own, and a
point on both directions or on every lane is hit by any of them.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
     - Checker
     - Test that hits it
   * - ``slot_load_ok_in_flight``
     - first successful load of the slot since reset
     - ``sj_cover_ctrl_chk``
     - ``loads_in_flight``
   * - ``slot_load_integrity_in_flight``
     - load result 2
     - ``sj_cover_ctrl_chk``
     - ``loads_in_flight``
   * - ``slot_load_same_keys_in_flight``
     - load result 3
     - ``sj_cover_ctrl_chk``
     - ``loads_in_flight``
   * - ``slot_load_size_in_flight``
     - load result 4
     - ``sj_cover_ctrl_chk``
     - ``loads_in_flight``
   * - ``slot_zeroize_in_flight``
     - zeroize command
     - ``sj_cover_ctrl_chk``
     - ``zeroize_in_flight``, ``zeroize_reload_traffic``, ``loads_in_flight``
   * - ``slot_reload_in_flight``
     - successful load of a slot that was loaded before
     - ``sj_cover_ctrl_chk``
     - ``zeroize_in_flight``, ``zeroize_reload_traffic``, ``loads_in_flight``
   * - ``ns_commit_in_flight``
     - commit while an I/O accepted with the namespace disabled runs
     - ``sj_cover_ctrl_chk``
     - ``ns_toggle_traffic``
   * - ``ns_recommit_in_flight``
     - commit while an I/O accepted under an earlier entry runs
     - ``sj_cover_ctrl_chk``
     - ``ns_toggle_traffic``, ``recommit_in_flight``
   * - ``ns_disable_in_flight``
     - disable while an I/O accepted with the namespace enabled runs
     - ``sj_cover_ctrl_chk``
     - ``ns_toggle_traffic``, ``recommit_in_flight``
   * - ``stall_egress_full``
     - egress stalled with all 80 pieces in the egress buffer
     - ``sj_cover_ctrl_chk``
     - ``egress_stall``
   * - ``seq_out_of_credits``
     - a group waits at the sequencer for egress credits
     - ``sj_cover_ctrl_seq_chk``
     - ``cts_long_run``, ``egress_stall`` and the command tests
   * - ``stall_tweak_queue_full``
     - egress stalled with all 8 entries of a tweak queue filled
     - ``sj_cover_ctrl_chk``
     - none, see below
   * - ``stall_every_context_open``
     - egress stalled with every context busy
     - ``sj_cover_ctrl_chk``
     - ``cts_interleave``
   * - ``reset_ingress_holds``
     - reset with a beat in the chunk buffer or a group at the repacker
       output
     - ``sj_cover_ctrl_chk``
     - ``reset_mid_traffic``
   * - ``reset_planner_holds``
     - reset with a chunk in a planner stage or a segment offered
     - ``sj_cover_ctrl_chk``
     - ``reset_mid_traffic``
   * - ``reset_seq_holds``
     - reset with a group in sequencer stage 1 or 2, or a tail waiting
     - ``sj_cover_ctrl_seq_chk``
     - ``reset_mid_traffic``
   * - ``reset_lane_holds``
     - reset with a block in a cipher lane
     - ``sj_cover_ctrl_lane_chk``
     - ``reset_mid_traffic``
   * - ``reset_cts_holds``
     - reset with a held block parked or a recombined block offered
     - ``sj_cover_ctrl_chk``
     - ``cts_reset_held``
   * - ``reset_egress_holds``
     - reset with pieces in the egress buffer or a beat on the port
     - ``sj_cover_ctrl_chk``
     - ``reset_mid_traffic``
   * - ``first_cycle_apb``
     - ``psel`` in the first cycle after reset
     - ``sj_cover_ctrl_chk``
     - ``reset_mid_traffic`` and every test that polls ``STATUS`` after reset
   * - ``first_cycle_desc``
     - ``desc_valid`` in the first cycle after reset
     - ``sj_cover_ctrl_chk``
     - ``reset_mid_traffic``
   * - ``first_cycle_beat``
     - an ingress beat accepted in the first cycle after reset
     - ``sj_cover_ctrl_chk``
     - ``reset_mid_traffic``

The tests named here were run on the small build. ``stall_tweak_queue_full``
is never hit, and we believe the design cannot reach it. The planner
reserves a unit's tweak only in the cycle it queues the unit's first
segment, and a stalled sequencer leaves at most seven such units between
the two: three in the planner's segment queue, the repacker's next segment
and current segment, and two groups in the repacker's output skid. In
``egress_stall``, which holds egress off for 1200 cycles three times while
16-byte units stream in, the deepest tweak queue held exactly 7 of its 8
entries. The point is kept and waived in ``dv/coverage_waivers.txt`` with
this reason. One entry of each tweak queue is never used, and the depth was
left as it is.

Model assumptions
-----------------

Where the specification leaves a choice, the model takes the reading below.
When a test and the design disagree, check this list first.

- For an early ``tlast`` the beat that carries it is the offending beat.
- A framing fault on a chunk for an idle context or a context busy in the
  other direction records 10 when the byte count is 0 or above 4096, and
  the chunk's own code (7 or 8) otherwise.
- The limit check of a linear scope counts the smaller of 2^s and
  ``last - first + 1`` units per key, and the tests use ranges on which
  both readings agree.
- ``ZERO_STATUS`` done is cleared by the next zeroize command only.
- A chunk that completes a tail and goes on into the next unit emits the
  bytes of the pieces it completes, a tail counting as one piece of ``b``
  bytes. The formula ``floor((open + c) / 16) * 16`` of the egress byte count
  only holds while every piece is a whole block.
- Every piece of a unit, not only the recombined block, fails with code 13
  when its slot has been zeroized or loaded again since the unit's first
  piece. The tests only give slot commands while the data has drained.

Coverage
--------

``make coverage`` builds every unit testbench and every top-level build in
``build/cov`` with Verilator line and user coverage, runs every unit and
top-level test on the same seeds as ``make test``, and merges the results with
``verilator_coverage --write``. The same run gives the test result, so
``make ci`` runs the tests only on these builds. The report goes to ``build/cov/report.txt`` and
annotated sources to ``build/cov/annotate``.

We count lines and branches the way ``verilator_coverage`` defines them. A
line point is a block of statements or one case item, and a branch point is
one arm of an ``if`` or of a ``?:`` operator. A point is hit when any instance
in any test hits it. Continuous assignments carry no points, so structural
files such as ``sj_top.sv`` report none, and the figure says more about
control flow than about datapath expressions. Files under ``rtl/chk/`` count
only for their ``cover property`` statements: the cover points of the test
plan above and ``failed_span_inside_beat`` in ``sj_top_fail_chk``. A cover
point counts once over every instance and both builds.

The target fails when a test fails, when lines or branches over ``rtl/`` fall
below 90%, when a cover property is never hit, or when a test writes no data.
Points that no test can reach are listed in ``dv/coverage_waivers.txt`` with
their reasons: state-case default arms that no encoding reaches, an
elaboration-time function of the scope resolver, and
the cover point of a full tweak queue.

The README's measured results give the coverage of the release's
``make ci`` run.
