Interface specification
=======================

This document gives everything that can be seen at the ports and registers
of ``sj_top``. A testbench and a reference model can be written from it
without reading the RTL. Where two requests meet on one address or resource
it says which outcome happens, or that the order is free.

Storsjon-ICE encrypts the write direction and decrypts the read direction
with XTS-AES-128 or XTS-AES-256 as defined in IEEE 1619. For data unit ``N``
and block ``j`` of the unit, ``C = E_K(P xor T) xor T`` with
``T = E_KT(N) * alpha^j`` and ``j`` counting from 0. Doubling by alpha shifts
the tweak left as a little-endian 128-bit integer and folds ``0x87`` into the
low byte when bit 127 falls out. ``N`` is encoded as 16 little-endian bytes,
as OpenSSL's XTS takes its IV. ``K`` and ``K_T`` must differ. A data unit
is any number of bytes from 16 to 2^24, so it has at most 2^20 blocks when
its partial block counts as one.

A unit of ``u`` bytes has ``m = floor(u / 16)`` full blocks ``P_0`` to
``P_{m-1}`` and, when ``b = u mod 16`` is not zero, a tail ``P_m`` of ``b``
bytes. Such a unit is ciphered with ciphertext stealing as IEEE 1619 defines
it. Encryption computes ``CC = E(P_{m-1}, T_{m-1})``, sends the first ``b``
bytes of ``CC`` as the tail ``C_m`` and encrypts ``P_m`` followed by the last
``16 - b`` bytes of ``CC`` with ``T_m`` to give ``C_{m-1}``. Decryption
deciphers ``C_{m-1}`` with ``T_m`` and the recombined block with
``T_{m-1}``. The egress carries ``C_{m-1}`` and then ``C_m``, in stream
order, so the unit's bytes leave in the same places as they came in. The
result is what OpenSSL's XTS gives for the whole unit at its true length.
We call ``P_{m-1}`` (or ``C_{m-1}``) the unit's held block and the two
together a stealing pair.

Builds and clocking
-------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Small build
     - Large build
   * - ``Lanes`` (blocks per cycle per direction)
     - 1
     - 2
   * - beat width (``tdata``)
     - 128 bits (16 bytes)
     - 256 bits (32 bytes)
   * - ``NumSlots`` (key slots)
     - 32
     - 256
   * - ``NumCtx`` (I/O contexts)
     - 64
     - 256
   * - ``NumNs`` (namespaces)
     - 8
     - 32

``rtl/sj_small.f`` and ``rtl/sj_large.f`` select the build. Context, slot and
namespace fields keep the large build's widths in both builds.

There is one clock, ``clk`` (target 575 MHz), and one active-low
asynchronous reset, ``rst_n``, which the integrator releases synchronously to
``clk``. APB runs on ``clk``. The block has one reset domain, so a reset
always resets all of it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``enc_in_tvalid``, ``enc_in_tready``
     - in, out
     - 1
     - write-direction ingress handshake
   * - ``enc_in_tdata``
     - in
     - beat
     - plaintext, byte ``i`` of the beat in bits ``[8i+7:8i]``
   * - ``enc_in_tlast``
     - in
     - 1
     - last beat of the chunk
   * - ``enc_in_tuser_ctx``
     - in
     - 8
     - context of the chunk
   * - ``enc_in_tuser_bytes``
     - in
     - 13
     - byte count of the chunk, 1 to 4096
   * - ``enc_out_tvalid``, ``enc_out_tready``
     - out, in
     - 1
     - write-direction egress handshake
   * - ``enc_out_tdata``
     - out
     - beat
     - ciphertext
   * - ``enc_out_tlast``
     - out
     - 1
     - last beat of the egress chunk
   * - ``enc_out_tuser_ctx``
     - out
     - 8
     - context of the egress chunk
   * - ``enc_out_tuser_bytes``
     - out
     - 13
     - byte count of the egress chunk
   * - ``enc_out_tuser_error``
     - out
     - 1
     - the beat holds bytes of a failed piece
   * - ``enc_out_tuser_io_end``
     - out
     - 1
     - the egress chunk ends its I/O
   * - ``dec_in_*``, ``dec_out_*``
     - 
     - 
     - the same for the read direction (ciphertext in, plaintext out)
   * - ``desc_valid``, ``desc_ready``
     - in, out
     - 1
     - descriptor handshake
   * - ``desc_ctx``
     - in
     - 8
     - context
   * - ``desc_ns``
     - in
     - 5
     - namespace
   * - ``desc_dir``
     - in
     - 1
     - 0 for a write (encrypt), 1 for a read (decrypt)
   * - ``desc_unit``
     - in
     - 64
     - starting data unit ``N``
   * - ``desc_block``
     - in
     - 20
     - starting block ``j`` inside the unit
   * - ``desc_bytes``
     - in
     - 32
     - I/O length in bytes
   * - ``psel`` ... ``pslverr``
     - 
     - 
     - APB4 slave, 12-bit byte address, 32-bit data, with ``pstrb`` and
       ``pprot``
   * - ``rot_kek``
     - in
     - 256
     - key-encryption key from the root of trust, byte ``i`` in bits
       ``[8i+7:8i]``
   * - ``rot_kek_valid``
     - in
     - 1
     - ``rot_kek`` is usable
   * - ``irq``
     - out
     - 1
     - level interrupt, from a flop

Streams
-------

Both directions behave the same way. Each ingress stream carries chunks, and
each chunk belongs to one I/O context. A chunk's ``tuser_ctx`` and
``tuser_bytes`` are constant over the chunk, its bytes are packed from byte
lane 0, every beat but the last is full, and ``tlast`` marks the last beat,
so a chunk of ``c`` bytes has ``ceil(c / beat bytes)`` beats. Chunks of
different contexts can be interleaved in any order. A chunk can end on any
byte, and the next chunk of the same I/O resumes exactly there.

Each ingress chunk produces at most one egress chunk, in the same order and
with the same context. The egress chunk carries the bytes whose output that
ingress chunk completed. Bytes of a block that is still open at the end of
a chunk are held in the context's carry record and leave with the chunk that
completes the block. An egress chunk of zero bytes sends no beat. The egress
chunk follows the same packing rules as ingress, and the unused bytes of its
last beat are zero. ``tuser_ctx``, ``tuser_bytes`` and ``tuser_io_end`` are
constant over the egress chunk. ``tuser_error`` is set on a beat that holds
any byte of a failed piece.

Egress byte count
~~~~~~~~~~~~~~~~~

Let ``open`` be the number of bytes held for the context before the chunk
(0 for the first chunk of an I/O) and ``c`` the chunk's byte count.

.. list-table::
   :header-rows: 1

   * - Chunk
     - Egress bytes
     - ``io_end``
   * - inside an I/O, not its last
     - ``open + c - rest``
     - 0
   * - the last chunk of an I/O (``c`` equals the bytes left)
     - ``open + c``
     - 1
   * - overrun (bytes left, but fewer than ``c``)
     - ``open + c``
     - 1
   * - chunk for an idle context, a context at or above ``NumCtx``, a
       context busy in the other direction, or a context whose I/O has had
       its last chunk and waits for its ``io_end`` beat to be accepted
     - ``c``
     - 0
   * - chunk with a byte count of 0 or above 4096
     - beat width in bytes (the chunk is one beat)
     - 0

Here ``rest`` is the number of bytes of an incomplete block or tail at the
chunk's end. When the unit size is a multiple of 16 it is simply
``(open + c) mod 16``. A unit's tail ends its unit and the next unit's blocks
start right after it, so for other unit sizes ``rest`` is counted from the
start of the unit the chunk ends in.

For example, a 4096-byte write with 4096-byte units sent as chunks of 100,
3000 and 996 bytes produces egress chunks of 96, 2992 and 1008 bytes, with 4
and then 12 bytes held between them.

A stealing pair always leaves with the chunk that completes its tail. A
chunk that completes a unit's held block but not its tail therefore emits 16
bytes fewer than the table gives, and the chunk that completes the tail
emits those 16 bytes more, ahead of the tail. ``open`` counts the bytes of
an incomplete block or tail only, so it stays at most 15, and a held block
never counts in it.

For example, a write of one 520-byte unit (32 full blocks and an 8-byte
tail) sent as chunks of 512 and 8 bytes produces egress chunks of 496 and 24
bytes. The first chunk completes ``P_0`` to ``P_31``, and ``P_31`` is held.
The second holds the tail, so it emits ``C_31`` and the 8 bytes of ``C_32``
with ``io_end``. Sent as chunks of 500 and 20 bytes instead, the same write
produces egress chunks of 496 and 24 bytes too, because the first chunk
completes only ``P_0`` to ``P_30`` and leaves 4 bytes open. A chunk of 16
bytes that completes nothing but a held block emits no beat. A write of two
such units sent as chunks of 512 and 528 bytes produces egress chunks of 496
and 544 bytes. The second chunk completes the first unit's tail (24 bytes
with ``C_31``) and all 33 pieces of the second unit.

Egress backpressure never drops or repeats a beat. ``tdata`` and ``tuser``
hold while ``tvalid`` is high and ``tready`` low.

Framing
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Ingress case
     - Outcome
   * - ``tuser_bytes`` 0 or above 4096 on a first beat
     - the chunk is that one beat, all its bytes leave as zeros with the
       error flag, and the context's I/O, if it has one in this direction,
       fails from here on. The beat does not count against the I/O's bytes
       and leaves the bytes held for the I/O in place
   * - ``tlast`` on a beat before the one the byte count calls for
     - the ingress fills the missing beats with zeros itself (``tready`` is
       low meanwhile), so the chunk keeps its byte count
   * - no ``tlast`` on the beat the byte count calls for
     - the chunk ends there anyway and the next beat starts a new chunk
   * - ``tuser_ctx`` or ``tuser_bytes`` changing inside a chunk
     - the chunk keeps the values of its first beat

In each case the offending beat is failed: every piece that holds a byte of
it, and every later piece of the same I/O, leaves as zeros with the error
flag, and the context's error code is set to framing (10). Pieces of the I/O
before it leave normally. A framing fault on a chunk for an idle context or
for a context busy in the other direction may record either 10 or the
chunk's own code (7 or 8).

Descriptors
-----------

The NVMe front end posts one descriptor per I/O before it sends the I/O's
first chunk. The first beat may follow the descriptor handshake by one
cycle, and the chunk waits inside the block until the context is set up. A
chunk whose first beat comes before its descriptor's handshake is either
taken as a chunk for an idle context or, when the descriptor is accepted
before the chunk is planned, as the new I/O's first chunk. Which of the two
happens is free, so the host must not rely on it.

A descriptor is refused when its context is at or above ``NumCtx``, when the
context is busy, or when the byte length is 0. When more than one cause
applies, ``DESC_ERR`` gives the first of these three. A refused descriptor
completes its handshake, changes nothing else, sets the ``DESC_ERR``
register and raises the descriptor interrupt. A running I/O of the same
context is untouched.

Otherwise the descriptor is accepted and the context is busy in the
descriptor's direction until the beat with ``tuser_io_end`` of its last
egress chunk is accepted. A descriptor whose handshake is in a later cycle
than that beat's handshake finds the context free.

An accepted descriptor can still start a failed I/O. Such an I/O consumes and
emits every byte, all of them as zeros with the error flag, and sets the
context's error code. It holds no block, and its ``rest`` is
``(open + c) mod 16`` counted from the start of the I/O, for every unit size
and every code (code 1 leaves the unit size unknown). The checks, in order,
where ``u`` is the namespace's unit size, ``m = floor(u / 16)`` and ``e`` is
the I/O's end measured from the start of the unit it ends in
(``0 < e <= u``):

.. list-table::
   :header-rows: 1

   * - Check
     - Code
   * - namespace at or above ``NumNs``, or not enabled
     - 1
   * - ``j`` past the unit's last block (``j > m``, or ``j = m`` when ``u``
       is a multiple of 16)
     - 2
   * - the I/O splits a stealing pair: it starts at a tail (``j = m`` when
       ``u`` is not a multiple of 16), or it ends after a unit's held block
       and before the end of its tail (``m * 16 <= e < u``)
     - 3
   * - ``N`` below the namespace's first unit or above its last unit
     - 4
   * - the I/O does not end on a block boundary or at a unit end (``e`` is
       not a multiple of 16 and not ``u``)
     - 5

So an I/O may end on any block boundary that does not split a stealing pair,
or at the end of a unit, tail included, and it may start at a unit's held
block and run through its tail. For a unit size that is a multiple of 16
the checks come down to ``j < u / 16`` and a byte length that is a multiple
of 16. For other unit sizes intake works out ``e`` with a short iterative
remainder.

Intake checks a descriptor before it completes the handshake, so
``desc_ready`` rises five cycles after ``desc_valid`` at the earliest, or 39
cycles when the namespace's unit size is not a multiple of 16. ``desc_ready``
comes from a flop and never depends on ``desc_valid`` in the same cycle, so
the host must hold ``desc_valid`` and the descriptor until the handshake.

Key scopes and units
--------------------

An I/O starts at unit ``N`` and block ``j`` and moves through consecutive
units. Each unit is resolved to a key slot from its namespace entry as it
starts, and a unit that cannot be resolved fails.

.. list-table::
   :header-rows: 1

   * - Mode
     - Slot of unit ``N``
   * - linear
     - ``base + (N >> s) - (first >> s)``
   * - rotation
     - ``base + (N mod m)``, ``m`` from 1 to 16, over the full 64-bit ``N``

A unit fails, with every later piece of its I/O, when its ``N`` is below the
first unit or above the last unit of the namespace (code 11), when the
namespace is disabled or has been committed again since the descriptor was
accepted (code 12, or 1 when the namespace was disabled when the tweak was
made), or when its slot is empty, closing, or has been loaded again since the
unit's tweak was made (code 13). When a unit fails more than one of these
checks, which of their codes is recorded is free. An I/O that would step
past ``N = 2^64 - 1`` fails from that unit on (code 15) rather than wrapping
to 0.
Every unit, including the first unit of the I/O, is checked against the
namespace's enable and epoch at the moment its first piece is issued. The
resolver never falls back to a neighboring key.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - descriptor refused
     - ``DESC_ERR`` set, descriptor interrupt
   * - failed descriptor
     - accepted, every byte leaves as zeros with the error flag
   * - chunk for an idle context, a context at or above ``NumCtx``, or on
       the other direction's port
     - its bytes leave as zeros with the error flag and ``io_end`` clear.
       The context's error code is set to 7 (idle) or 8 (other direction).
       A context at or above ``NumCtx`` sets ``GLOBAL_ERR`` instead. An
       I/O running on the context in the other direction is not affected
   * - chunk for a context whose I/O has had its last chunk, before its
       ``io_end`` beat is accepted
     - a chunk for an idle context (code 7), though the context stays busy
   * - chunk with more bytes than the I/O has left, when it has some left
       (code 9)
     - the whole chunk, the open bytes and a held block leave as zeros with
       the error flag and ``io_end``, which ends the I/O. The egress count
       is ``open + c``, plus 16 when a block was held
   * - framing fault (code 10)
     - see Framing
   * - unit out of scope, namespace disabled or recommitted, slot empty,
       closing or reloaded
     - the I/O fails from that unit on
   * - key load failure
     - the slot stays empty and ``LOAD_STATUS`` gives the cause

A failed piece leaves as zeros on both directions, so no encrypt-direction
egress ever carries plaintext. A failed I/O still consumes and emits every
byte, so the stream stays aligned. A context records the first error code it
sees until software clears it, and every recorded error raises the context
error interrupt when it is enabled.

A stealing pair fails as a whole. When the held block, the tail or the
recombined block fails for any reason (scope, namespace, slot, zeroize,
reload, framing or overrun), both ``C_{m-1}`` and ``C_m`` leave as zeros
with the error flag, and every later piece of the I/O fails. The recombined
block reads its slot again when it enters the cipher, so a slot that closes
or is loaded again between the held block and the recombined block fails
the pair with code 13. A held block never leaves as plaintext or as the
unrecombined output of the cipher. A reset drops every held block.

An I/O that the host cannot finish, for example after a host DMA error, is
ended by sending its remaining bytes with any data and discarding the
output, or by a reset of the block.

Commands that meet traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~

Namespace and slot commands may be given at any time, while I/Os that use
the namespace or slot are running. Which blocks a command reaches depends on
the cycle, so the outcome is given as a rule that holds for every timing.
Every piece of an I/O is one of two things: its correct output, or zeros with
the error flag. Once a piece of an I/O has failed, every later piece of that
I/O fails too, in stream order, and the context records the code of the
first failure. A stealing pair counts as one piece here.

.. list-table::
   :header-rows: 1

   * - Command
     - Pieces that may fail
     - Code
   * - zeroize of slot ``s``
     - a piece whose unit uses slot ``s`` and that reads its key after the
       command's write to ``SLOT_CMD``. A piece that read the key earlier is
       correct. A piece that leaves egress before the write cannot fail, and
       a piece of a unit that uses slot ``s`` whose last ingress beat is
       accepted after ``ZERO_STATUS`` shows done always fails
     - 13
   * - load of slot ``s`` after a zeroize
     - a unit whose tweak was made before the load completed fails when it
       is issued (its generation differs). A unit whose tweak is made after
       the load completed uses the new key, so across a zeroize and a load
       each unit of a running I/O is correct under the old key, correct
       under the new key or failed, and once a unit has used the new key no
       later unit of the I/O uses the old one
     - 13
   * - disable of namespace ``n``
     - the first piece of a unit of ``n`` that is issued after the command,
       and every later piece. A unit that has issued its first piece
       finishes with its key
     - 12, or 1 when the unit's tweak was made after the disable
   * - commit of namespace ``n`` (after a disable)
     - as for a disable: units of an I/O whose descriptor was accepted
       before the commit fail from the first unit issued after it
     - 12, or 1 when the unit's tweak was made while ``n`` was disabled
   * - load, zeroize or namespace command on another slot or namespace,
       register reads, error clears
     - none
     - 

A piece of a unit that started before a command is never correct with the
key of another slot or with another namespace entry. Intake checks a
descriptor against the namespace entry as it reads it when the checks
start, which is some cycles before the handshake (more for a unit size that
is not a multiple of 16, and while the first-tweak queue is full). A
descriptor whose checks start while its namespace is disabled
fails with code 1 (and holds no block), even when a commit completes before
its handshake. A commit that
completes after the checks start is caught at every unit by the epoch check
(code 12), and the I/O keeps the unit size it was accepted with. A
descriptor whose checks start after a commit completes uses the new entry.
Because pieces of the same I/O leave in order,
a test can check the rule by finding the first failed piece of each I/O and
comparing every piece before it with the expected output.

Key slots
---------

A key enters a slot only wrapped with AES key wrap (RFC 3394, section 2.2)
under the 256-bit ``rot_kek``. The wrapped key is 40 bytes for XTS-AES-128
(a 32-byte ``K || K_T``) or 72 bytes for XTS-AES-256 (64 bytes), where ``K``
is the first half and ``K_T`` the second. Software writes the wrapped bytes
into ``KEY_WRAP0`` to ``KEY_WRAP17`` (byte ``4w + b`` in bits ``[8b+7:8b]`` of
word ``w``), the length into ``KEY_LEN``, and starts a load through
``SLOT_CMD``. A load checks, in order, and stops at the first failure with
the slot left empty:

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - ``rot_kek_valid`` low
     - 6
   * - slot at or above ``NumSlots``
     - 8
   * - slot valid or closing
     - 5
   * - ``KEY_LEN`` not 40 for XTS-AES-128 or not 72 for XTS-AES-256
     - 4
   * - integrity value not ``A6A6A6A6A6A6A6A6``
     - 2
   * - ``K`` equal to ``K_T``
     - 3
   * - none
     - 1 (loaded)

A successful load makes the slot valid and changes its generation. No
register ever returns key material, and the staging registers read as zero.

We count the cycles of a slot command from its command cycle, the cycle in
which its ``SLOT_CMD`` write completes. A load runs its checks in the cycle
after the command cycle, and that is the only cycle in which it samples
``rot_kek_valid``. A load that has passed its checks runs to its end even
when ``rot_kek_valid`` falls. The unwrap takes ``rot_kek`` and the words of
``KEY_WRAP0`` to ``KEY_WRAP17`` two cycles after the command cycle, so
``rot_kek`` must keep its value through the first cycle in which
``rot_kek_valid`` is low. The next APB write completes three cycles after
the command cycle at the earliest. Software may therefore rewrite the
staging registers and ``KEY_LEN`` as soon as the ``SLOT_CMD`` write has
completed, and the running load keeps the values it was started with.

A zeroize marks the slot closing at once, so every unit that reads its key
from then on fails. It waits until every block that read the key earlier
has left the cipher lanes, writes zeros over the slot, makes it empty,
changes its generation and sets ``ZERO_STATUS`` done, within 96 cycles of
the command even under full traffic. The slot is closing from the cycle
after the zeroize's command cycle until the cycle in which zeros are written
over it, and it is empty two cycles before ``ZERO_STATUS`` shows done. A
zeroize of a slot at or above ``NumSlots`` changes no slot and reports done
with that slot.

Load and zeroize have separate busy bits and do not wait for each other.
When they meet on one slot, the load's result depends on the cycles below,
where ``L`` and ``Z`` are the command cycles of the load and the zeroize.
``E`` is the cycle in which the load ends. A load that runs ends by writing
the slot row or by the unwrap finding result 2 or 3. It ends in
``E = L + 746`` (XTS-AES-128) or ``L + 1448`` (XTS-AES-256), or in
``L + 726`` and ``L + 1422`` when the unwrap finds result 2 or 3. A row
write that meets the zero write of a zeroize of another slot waits a
cycle, and the load then ends one cycle later. A load refused by its
checks ends in its check cycle (``E = L + 1``), and a load aborted by a
zeroize ends in the cycle after the zeroize's command cycle
(``E = Z + 1``).
``LOAD_STATUS`` shows busy clear and ``IRQ_STATUS`` shows load done two
cycles after ``E``.

.. list-table::
   :header-rows: 1

   * - Case
     - Load result
   * - ``Z < L`` and the slot closing in cycle ``L + 1``
     - 5, or 6 when ``rot_kek_valid`` is low in cycle ``L + 1``, because
       the checks run in the order of the list above
   * - ``L < Z`` and the load refused by its checks
     - the refusal code (4, 5, 6 or 8)
   * - ``L < Z < E`` and the load past its checks
     - 7, and the slot ends empty
   * - ``Z >= E``
     - the unwrap's own result (1, 2 or 3). After 1 the zeroize empties the
       slot again

A load issued after software has read ``ZERO_STATUS`` done, or
``SLOT_STATE`` with closing clear, after the zeroize command finds the slot
empty.

Once ``ZERO_STATUS`` shows a zeroize done, no part of the slot's ``K``,
``K_T`` or reverse material, and none of their round keys, is left in any
flop, latch or RAM output of the block. Blocks of other slots keep moving
while it runs. A cipher stage that holds no block holds a zero key, a key
read port gives zeros except in the cycle that answers a read of a valid
slot that is not closing, and the unwrap engine clears every register that
held key material or the key-encryption key's round keys when a load ends,
whatever its result, and when a load is aborted.

Reset
-----

While ``rst_n`` is low, ``enc_in_tready``, ``dec_in_tready``, ``desc_ready``
and ``pready`` are low, ``tvalid`` of both egress streams is low and ``irq``
is low. Reset ends every I/O, empties every slot, disables every namespace
(epoch 0) and clears all status, and every read-write register reads as
zero. In the first cycle after reset the data ports and APB accept
transfers, and a descriptor presented there is taken in and checked with the
timing given in "Descriptors". The key manager clears every slot row after
reset, which takes ``NumSlots`` cycles and a few more, and shows
``STATUS.km_ready`` when done. A slot command before that is answered with
``PSLVERR``. A chunk or descriptor in the middle of a transfer when reset is
asserted is lost, and the host must send it again.

Registers
---------

APB4 accesses are 32 bits wide. Every access takes exactly one wait state:
``pready`` is low in the first cycle of the access phase and high in the
second, which carries ``prdata`` and ``pslverr``. A read returns the
register's value in the first cycle, and a write takes effect at the end of
the second. ``pprot`` and ``paddr[1:0]`` are ignored. ``PSLVERR`` is
returned for an address with no register, a write to a read-only register, a
command while the engine it needs is busy or not ready, a slot operation
other than 1 or 2, and a write to a command register without all four
``pstrb`` bits. Such a write changes nothing. A command write is checked
against its engine's busy bit in the first cycle of the access phase, the
cycle whose value a read returns. A load whose ``SLOT_CMD`` write completes
in cycle ``E + 2`` or earlier (``E`` as in Key slots) is therefore answered
with ``PSLVERR``, and one that completes in ``E + 3`` or later is taken.
Byte strobes apply to read-write registers. Reserved bits read as zero. An
event in the cycle in which a write of 1 clears its bit sets the bit again.
This holds for ``IRQ_STATUS``, ``DESC_ERR`` (with that refusal's cause and
context), ``GLOBAL_ERR`` and ``CTX_ERR_PEND`` (with the new code).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - ``0x534A4943``
   * - 0x004
     - ``BUILD``
     - RO
     - [3:0] lanes, [12:4] key slots, [21:13] contexts, [27:22] namespaces
   * - 0x008
     - ``STATUS``
     - RO
     - [0] ``rot_kek_valid``, [1] ``km_ready``
   * - 0x010
     - ``IRQ_STATUS``
     - RO / W1C
     - [0] context error (RO, any ``CTX_ERR_PEND`` bit set), [1] descriptor
       refused, [2] load done, [3] zeroize done, [4] namespace command done
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - same bits; ``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``, one
       cycle later
   * - 0x020
     - ``NS_SEL``
     - RW
     - [4:0] namespace for ``NS_CMD`` and ``NS_STATE``. The staging
       registers ``NS_CFG`` to ``NS_LAST_HI`` are one set for all
       namespaces
   * - 0x024
     - ``NS_CFG``
     - RW
     - [0] rotation mode, [1] limit is 2^44 blocks (else 2^36), [15:8] base
       slot, [19:16] ``m - 1``, [29:24] shift ``s``
   * - 0x028
     - ``NS_UNIT``
     - RW
     - [24:0] unit size in bytes
   * - 0x02C, 0x030
     - ``NS_FIRST_LO``, ``NS_FIRST_HI``
     - RW
     - first unit ``N``
   * - 0x034, 0x038
     - ``NS_LAST_LO``, ``NS_LAST_HI``
     - RW
     - last (maximum) unit ``N``
   * - 0x03C
     - ``NS_CMD``
     - W / R
     - write [0] commit the staging registers into namespace ``NS_SEL``,
       [1] disable it; read [0] busy, [6:4] result of the last command
   * - 0x040
     - ``NS_STATE``
     - RO
     - [0] enabled, [31:16] epoch of namespace ``NS_SEL``
   * - 0x080 to 0x0C4
     - ``KEY_WRAP0`` to ``KEY_WRAP17``
     - WO
     - wrapped key staging, read as zero
   * - 0x0C8
     - ``KEY_LEN``
     - RW
     - [6:0] wrapped length in bytes
   * - 0x0CC
     - ``SLOT_CMD``
     - WO
     - [7:0] slot, [8] XTS-AES-256, [13:12] operation (1 load, 2 zeroize)
   * - 0x0D0
     - ``LOAD_STATUS``
     - RO
     - [0] busy, [7:4] result of the last load, [15:8] its slot
   * - 0x0D4
     - ``ZERO_STATUS``
     - RO
     - [0] busy, [1] done since the last zeroize command (a load command
       leaves it), [15:8] slot
   * - 0x0D8
     - ``SLOT_SEL``
     - RW
     - [7:0] slot for ``SLOT_STATE``
   * - 0x0DC
     - ``SLOT_STATE``
     - RO
     - [0] valid, which a zeroize leaves as it is until the zeros are
       written, [1] closing, [2] XTS-AES-256, [31:16] generation
   * - 0x100
     - ``CTX_SEL``
     - RW
     - [7:0] context for ``CTX_STATE``
   * - 0x104
     - ``CTX_STATE``
     - RO
     - [0] busy, [1] direction, [2] setup pending, [12:8] error code
   * - 0x110
     - ``DESC_ERR``
     - RO / W1C
     - [0] a descriptor was refused (write 1 to clear the register), [2:1]
       cause of the first refusal since reset or the last clear (1 busy, 2
       zero length, 3 context out of range), [15:8] its context
   * - 0x114
     - ``GLOBAL_ERR``
     - RO / W1C
     - [0] a chunk arrived for a context at or above ``NumCtx``
   * - 0x180 to 0x19C
     - ``CTX_ERR_PEND0`` to ``CTX_ERR_PEND7``
     - RO / W1C
     - bit ``b`` of word ``w`` is set while context ``32w + b`` holds an
       error code; writing 1 clears the bit and the code

Namespace commands
~~~~~~~~~~~~~~~~~~

A commit copies the staging registers into the entry, enables it and adds 1
to its epoch. It checks, in order, and stops at the first failure with the
entry unchanged:

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - namespace at or above ``NumNs``
     - 7
   * - entry enabled (disable it first)
     - 2
   * - unit size below 16 or above 2^24
     - 3
   * - first unit above last unit
     - 6
   * - a reachable slot at or above ``NumSlots``; linear:
       ``base + (last >> s) - (first >> s)``, rotation: ``base + m - 1``
     - 4
   * - a key covering more blocks than the limit over the range from first
       to last unit, where a key covers its units times
       ``ceil(unit size / 16)`` blocks, a tail counting as a block (see
       below)
     - 5
   * - none
     - 1 (committed)

The units of one key are counted exactly over the range. In rotation mode
a key covers ``ceil((last - first + 1) / m)`` units. In linear mode it is the
largest number of units of the range that share one key index: the whole
range when it lies inside one index, the larger of its two partial spans
when it touches two, and ``2^s`` when it touches more.

A disable clears the enable and keeps the epoch, and reports result 1. A
disable of a namespace at or above ``NumNs`` reports 7. Both commands set
``NS_CMD`` busy while they run, then the result and the namespace
interrupt. A command uses ``NS_SEL``, and a commit the staging registers,
as they are in the cycle in which its ``NS_CMD`` write completes, so
software may rewrite them while it runs.

A commit or disable and a unit start can meet. A unit whose first piece is
issued after the entry changes fails, and a unit already started finishes
with its key. A tweak made from the old entry is never used for a unit that
starts after the change, because the epoch check at the first piece fails it.

Latency and throughput
----------------------

With its tweak ready and no egress backpressure, a block leaves at most 40
cycles after its last ingress beat, the first block of a chunk included.
The exceptions are the two blocks of a stealing pair, a block that follows
a stealing pair of its direction in stream order and whose last ingress beat
is accepted before that pair has left egress, and in the large build a
block that shares an egress beat with ``C_{m-1}``. These blocks wait for
the pair. Egress keeps stream order and sends only full beats until a chunk
ends, and ``C_{m-1}`` takes two passes through the cipher, so no design
could hold these blocks to 40 cycles.

The throughput targets are for I/Os of 4 KiB (eight 512-byte units, or one 4
KiB unit) in 512-byte chunks, with random slots and both directions busy,
and both builds meet them at that length. With 512-byte units the small
build carries at least 90% of 128 bits per cycle per direction. The large
build carries at least 95% of 256 bits per cycle per direction with 4 KiB
units and chunks from 64 interleaved contexts, and 88% with 512-byte units.
The small build encrypts its tweaks in the write lane, so ``enc_in_tready``
is low for one cycle for each unit tweak and first tweak it makes, in either
direction. Shorter I/Os are limited by descriptor intake and fall below
these figures, most in the large build (the README gives the measured figure
for one 512-byte unit per I/O). A unit with a tail costs its direction about
one cipher latency of idle slots, because the recombined block goes through
the cipher after the held block has left it, and no throughput target covers
such units.
