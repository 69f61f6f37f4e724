Araucaria-FIB interface specification
======================================

Araucaria-FIB looks up one key per cycle on each of two lanes. Every key gets
one result, exactly ``L = 72`` cycles after it was accepted unless the result
consumer holds the result stream back. Each lane holds its own copy of every
lookup table. A control CPU writes the tables through a 64-bit update stream
and makes a batch of writes visible with a commit, which takes effect in each
lane between two keys. Every result carries the epoch of the table state that
answered it.

This document specifies what is seen at the ports and in the registers. It is
the reference for the reference model and the tests. Numbers given here are
the specification's, and the RTL package ``ar_pkg`` carries the same values.

Ports
-----

There is one clock (``clk``, 425 MHz) and one synchronous, active-low reset
(``rst_n``). Lane ports are packed arrays with the lane as the outer index,
for example ``key_hdr[1]`` is lane 1's header vector.

.. list-table:: Ports of ``ar_top``
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``key_valid[l]``
     - in
     - 1
     - Lane ``l`` offers a key
   * - ``key_ready[l]``
     - out
     - 1
     - Lane ``l`` accepts the key in this cycle
   * - ``key_hdr[l]``
     - in
     - 320
     - Parsed header vector
   * - ``key_port[l]``
     - in
     - 8
     - Ingress port
   * - ``key_vrf[l]``
     - in
     - 12
     - VRF
   * - ``key_profile[l]``
     - in
     - 4
     - Profile proposed by the parser
   * - ``key_tag[l]``
     - in
     - 16
     - Opaque tag returned with the result
   * - ``res_valid[l]``
     - out
     - 1
     - Lane ``l`` presents a result
   * - ``res_ready[l]``
     - in
     - 1
     - The consumer takes the result in this cycle
   * - ``res_tag[l]``
     - out
     - 16
     - Tag of the key
   * - ``res_epoch[l]``
     - out
     - 16
     - Epoch the key was looked up in
   * - ``res_status[l]``
     - out
     - 2
     - Status (see Results)
   * - ``res_reason[l]``
     - out
     - 4
     - Reason code
   * - ``res_source[l]``
     - out
     - 2
     - Deciding source
   * - ``res_queue[l]``
     - out
     - 4
     - CPU queue, for status CPU
   * - ``res_path[l]``
     - out
     - 16
     - Path-list index the FIB walk started from
   * - ``res_adj_index[l]``
     - out
     - 14
     - Adjacency index
   * - ``res_adj_data[l]``
     - out
     - 64
     - Adjacency word
   * - ``res_acl_hit[l]``
     - out
     - 1
     - An ACL rule matched
   * - ``res_acl_rule[l]``
     - out
     - 13
     - Winning ACL rule
   * - ``res_acl_action[l]``
     - out
     - 2
     - Action of the winning rule
   * - ``res_member[l]``
     - out
     - 9
     - ECMP member used (row offset and slot)
   * - ``res_backup[l]``
     - out
     - 1
     - The backup adjacency of the member was used
   * - ``res_rpf_verdict[l]``
     - out
     - 2
     - Verdict of the reverse-path check (see Reverse-path check)
   * - ``upd_tvalid``
     - in
     - 1
     - Update stream beat valid
   * - ``upd_tready``
     - out
     - 1
     - Update stream beat accepted
   * - ``upd_tdata``
     - in
     - 64
     - Update stream data
   * - ``upd_tlast``
     - in
     - 1
     - Last beat of a message
   * - ``live_valid``
     - in
     - 1
     - Liveness event offered
   * - ``live_ready``
     - out
     - 1
     - Liveness event accepted
   * - ``live_index``
     - in
     - 12
     - Liveness bit index
   * - ``live_state``
     - in
     - 1
     - New state of the bit (1 is up)
   * - ``s_axil_*``
     - in/out
     - 
     - AXI4-Lite slave, 12-bit address, 32-bit data (AW, W, B, AR and R
       channels with ``awprot``, ``arprot``, ``wstrb``, ``bresp`` and
       ``rresp``)
   * - ``irq``
     - out
     - 1
     - Interrupt, level, high while an enabled interrupt status bit is set

All handshakes follow the AXI rule: a transfer happens in a cycle in which
valid and ready are both high, a source keeps valid and its data stable until
the transfer, and no ready depends combinationally on valid. Every output is
driven from a register.

Keys and results
----------------

Acceptance and credits
~~~~~~~~~~~~~~~~~~~~~~

A lane counts its outstanding keys, those accepted and whose result has not
yet been taken. ``key_ready[l]`` is high in a cycle exactly when the block has
finished initialisation and fewer than 128 keys of lane ``l`` are outstanding
at the start of that cycle. A consumer that holds ``res_ready`` low therefore
stops the key stream after 128 keys, and nothing is lost.

Latency and order
~~~~~~~~~~~~~~~~~

Results leave a lane in the order their keys were accepted, one per key, and
never cross lanes. If key ``k`` was accepted in cycle ``a(k)``, its result is
first presented in cycle ``max(a(k) + 72, t(k-1) + 1)``, where ``t(k-1)`` is
the cycle in which the previous result of the lane was taken. With
``res_ready`` held high every result therefore appears exactly 72 cycles after
its key, whatever the profile, family, key width or table contents.

Epochs
~~~~~~

Each lane has an epoch counter, zero after reset, that advances by one with
every commit message (see Updates), wrapping at 2\ :sup:`16`. A key is stamped
with its lane's epoch when it enters the lookup pipeline, and every table it
reads answers as committed at that epoch. Epochs within a lane never decrease.
The lanes apply a commit independently, so at one moment they can differ.

Profile choice
~~~~~~~~~~~~~~

Each key is looked up under one of 16 profiles. The VRF binding of the key's
VRF is used when it is valid, otherwise the port binding of its ingress port
when that is valid, otherwise the key's own ``key_profile``.

Header bytes, keys and hashes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The header vector holds 40 bytes. Byte ``i`` is ``key_hdr[319-8i -: 8]``, so
byte 0 is the most significant. A byte selector value of 40 or more selects a
zero byte.

The profile builds three keys from the header:

* The LPM address is 4 bytes (IPv4) or 16 bytes (IPv6) starting at header byte
  ``lpm_offset``, the first byte most significant. Bytes past the end read as
  zero.
* The exact-match key has 37 bytes. Key byte ``j`` is header byte
  ``em_sel[j]`` and sits at key bits ``[295-8j -: 8]``. The key is then ANDed
  with the 296-bit ``em_mask``.
* The ACL key is built the same way from ``acl_sel`` and ``acl_mask``.
* The RPF address is built like the LPM address from ``rpf_offset`` (see
  Reverse-path check).

All hashes are CRC-16 without reflection, with a zero initial value and no
final XOR, over the message taken most significant bit first. With the message
bits ``m[n-1] .. m[0]``, processing starts with ``m[n-1]``.

.. list-table:: Hashes
   :header-rows: 1

   * - Hash
     - Polynomial
     - Message
   * - Exact-match table 0 to 3
     - 0x8005, 0x1021, 0x3D65, 0x8BB7
     - Masked exact-match key, 296 bits
   * - ECMP
     - 0xC867
     - Header vector with every byte ``i`` whose ``ecmp_bytes[i]`` is 0 set
       to zero, 320 bits
   * - CPU queue
     - 0x0589
     - Header vector masked by ``cpu_bytes`` the same way, 320 bits

For example, CRC-16 with polynomial 0x8005 over the 8-bit message 0x01 is
0x8005.

Longest-prefix match
~~~~~~~~~~~~~~~~~~~~

When the profile's ``lpm_en`` is set, the LPM address is looked up in the
key's VRF and the profile's family (``lpm_v6``). The answer is the result of
the longest configured prefix of that VRF and family that contains the
address, or a miss when none does. Prefix lengths run from 0 to 32 for IPv4
and 0 to 128 for IPv6. How prefixes are stored is described under Search
tables; the answer depends only on the prefixes that the committed tables
encode.

Exact match
~~~~~~~~~~~

When the profile's ``em_en`` is set, the exact-match key is looked up in four
hash tables and in a stash of 64 entries. With ``em_double`` 0 the key is
single width: the key builder zeroes key bits 135:0 before the hashes, and
only bits 295:136 are compared. With ``em_double`` 1 the key is double width,
all 296 bits count, and it is stored as two halves in two different tables.
When ``em_en`` is 0 the key reads neither the tables nor the stash and the
exact-match engine does not decide.

Table ``t`` (0 to 3) holds 16,384 entries (scaled). The key's slot index in
table ``t``, ``index[t]``, is the low ``log2(depth)`` bits of the key's hash
of table ``t`` (see Hashes). Every key reads the entry at ``index[t]`` in each
of the four tables. An entry is 199 bits:

.. list-table:: Exact-match entry (table 14)
   :header-rows: 1

   * - Bits
     - Field
   * - 159:0
     - ``key``, the 160-bit key half
   * - 160
     - ``valid``
   * - 162:161
     - ``key_class``
   * - 163
     - ``wide``, set in both halves of a double-width key
   * - 164
     - ``half``: 0 holds key bits 295:136, 1 holds key bits 135:0
       zero-extended to 160 bits
   * - 166:165
     - ``partner_table``, the table of the other half
   * - 180:167
     - ``partner_index``, the slot index of the other half in that table
   * - 198:181
     - ``result``, 18 bits (kind above value, see Merging the sources)

``partner_index`` holds the index zero-extended to 14 bits, so at reduced
depth its upper bits are 0. In a single-width entry the ``half``,
``partner_table`` and ``partner_index`` fields are ignored.

Table ``t`` has a single-width hit when the key is single width and the entry
at ``index[t]`` has ``valid`` 1, ``wide`` 0, ``key_class`` equal to the
profile's ``em_class``, and ``key`` equal to key bits 295:136.

A double-width key has a pair hit in tables ``t`` and ``u`` when the entries
at ``index[t]`` and ``index[u]`` both have ``valid`` 1, ``wide`` 1 and
``key_class`` equal to ``em_class``, and:

* the entry of table ``t`` has ``half`` 0 and ``key`` equal to key bits
  295:136,
* the entry of table ``u`` has ``half`` 1 and ``key`` equal to
  ``{24'b0, key[135:0]}``,
* the entry of table ``t`` has ``partner_table`` ``u`` and ``partner_index``
  ``index[u]``, and the entry of table ``u`` has ``partner_table`` ``t`` and
  ``partner_index`` ``index[t]``.

A half whose partner is missing, points elsewhere, or has another class or
width does not hit, and neither does a wide entry for a single-width key or a
narrow one for a double-width key. For example, a double-width key with
halves in tables 3 (half 0, at ``index[3] = 0x0123``) and 1 (half 1, at
``index[1] = 0x2F00``) hits when the table 3 entry names table 1 and index
0x2F00 and the table 1 entry names table 3 and index 0x0123.

Normally a key hits in at most one table or pair. While the insert engine
moves an entry, the key can be found in two places, both copies of one entry.
The lowest-numbered table then wins: for a single-width key the lowest table
``t`` with a hit, for a double-width key the lowest table ``t`` holding the
half 0 of a pair hit. The answer is the 18-bit ``result`` of that entry (of
its half 0 for a double-width key).

A stash entry holds a whole key:

.. list-table:: Stash entry
   :header-rows: 1

   * - Bits
     - Field
   * - 295:0
     - ``key``, 296 bits, with bits 135:0 zero for a single-width key
   * - 296
     - ``wide``
   * - 298:297
     - ``key_class``
   * - 316:299
     - ``result``

Each lane has its own valid bit for each of the 64 stash entries, and the
entries themselves are shared by the two lanes. Stash entry ``i`` hits in
lane ``l`` when its valid bit of lane ``l`` is set, ``wide`` equals
``em_double``, ``key_class`` equals ``em_class``, and ``key`` equals the whole
296-bit key. When several stash entries hit, the lowest index answers. A table
hit always wins over a stash hit.

The exact-match engine decides when the key hits, in the tables or the stash,
and the answering result's kind is not miss. A hit whose result is a miss
counts as a hit but leaves the decision to the other sources.

The tables are read at stage 5 and the stash at stage 7. When ``em_en`` is
set, the four exact-match table reads are among the reads made for the key,
so an uncorrectable error in any of them makes the result an error punt,
whatever the hit. The stash has no check bits. A key punted for an error in
its exact-match reads counts as neither an exact-match hit nor a stash hit. An
error in another table, the reads of the reverse-path check included, does not
change these counts.

Each lane counts exact-match hits (one per key that hits in a table or in the
stash) and stash hits (one per key answered from the stash).

ACL
~~~

When the profile's ``acl_en`` is set, the ACL key is classified against rule
set ``acl_set``, one of 16. A rule set is an ordered list of rules from the
lane's rule table (table 17, 8K rules), and a lower rule number has priority.
The answer is the lowest-numbered rule of the set that matches the key, or a
miss when none matches. With ``acl_en`` clear the ACL reads nothing, never
hits and counts nothing.

The hardware never scans a list. Each rule set is compiled by software into a
program of instructions: one root instruction in the set's root register
(table 16), and a tree of instructions in the search-column banks that the
carve map gives to the ACL. The walk of the key through the program ends in a
leaf naming up to four candidate rules. The candidates are read and checked
in full against the key, and the matching candidate with the lowest rule
number is the answer. The compiler must therefore put into every leaf the
first match of every key that can reach it. The answer then equals a
sequential first match over the set's list, which is how the reference model
computes it. The scheme follows the n-ary comparison search over sorted
boundaries and the pipelined instruction program with skip of the thesis
"Packet filtration in 100G networks" (sections 5.1 and 5.2).

.. list-table:: ACL result
   :header-rows: 1

   * - Field
     - Meaning
   * - hit
     - A rule matched
   * - rule
     - 13-bit number of the matching rule
   * - action
     - 0 permit, 1 deny, 2 redirect, 3 to CPU
   * - value
     - 16-bit rule value: the path-list index of a redirect, or the CPU
       queue in bits 3:0 for to CPU

A hit of any action sets ``res_acl_hit``, ``res_acl_rule`` and
``res_acl_action``, whichever source decides the key. Only a hit whose action
is not permit decides (see Merging the sources). For example, a profile with
precedence ACL then LPM and a deny rule that matches gives status drop with
reason ACL deny, while a permit rule that matches leaves the answer to the LPM
and still reports the rule.

Rules
^^^^^

A rule word (table 17) is 371 bits. Fields A to E are slices of the ACL key,
where key byte 0 is the most significant (key bits 295:288).

.. list-table:: Rule word
   :header-rows: 1

   * - Bits
     - Field
     - Match on key bytes
   * - 127:0
     - ``a_value``
     - A, bytes 0 to 15
   * - 135:128
     - ``a_len``
     - 
   * - 263:136
     - ``b_value``
     - B, bytes 16 to 31
   * - 271:264
     - ``b_len``
     - 
   * - 287:272
     - ``c_low``
     - C, bytes 32 and 33
   * - 303:288
     - ``c_high``
     - 
   * - 319:304
     - ``d_low``
     - D, bytes 34 and 35
   * - 335:320
     - ``d_high``
     - 
   * - 343:336
     - ``e_value``
     - E, byte 36
   * - 351:344
     - ``e_mask``
     - 
   * - 352
     - ``valid``
     - 
   * - 354:353
     - ``action``
     - 
   * - 370:355
     - ``value``
     - 

A rule matches when it is valid and all five fields match:

* A and B are prefixes. The top ``min(len, 128)`` bits of the field must equal
  those of the value, so a length of 0 matches every key.
* C and D are ranges, ``low <= field <= high`` as unsigned numbers. A range
  with ``low > high`` matches nothing.
* E matches when ``(E & e_mask) == (e_value & e_mask)``.

The fields are compared with the masked ACL key, so a byte that the profile's
``acl_mask`` clears is compared as zero.

Program
^^^^^^^

Every instruction is a 512-bit word with this header in bits 31:0.

.. list-table:: Instruction header
   :header-rows: 1

   * - Bits
     - Field
   * - 1:0
     - ``kind``: 0 empty, 1 compare, 2 hash, 3 leaf
   * - 4:2
     - ``count``
   * - 7:5
     - ``skip``, columns passed over before the children
   * - 23:8
     - ``base``, column address of the child block
   * - 30:24
     - ``child_field``, the field selector of every instruction in the
       child block
   * - 31
     - Spare, ignored

An instruction works on one field of the ACL key, named by a 7-bit field
selector. Bits 5:0 are the offset of the field's first key byte, and bit 6
(wide) selects a 128-bit field (key bytes ``offset`` to ``offset + 15``)
instead of a 32-bit one (bytes ``offset`` to ``offset + 3``). The first byte
is the most significant, and bytes past byte 36 read as zero. The root
instruction's own selector is in bits 510:504 of the root word. Every other
instruction works on the field that its parent's ``child_field`` names.

.. list-table:: Instruction kinds
   :header-rows: 1

   * - Kind
     - Bits used
     - Child index ``i``
   * - Compare
     - 32-bit field: seven boundaries, boundary ``j`` in bits
       ``32j+63:32j+32``. 128-bit field: three boundaries, boundary ``j`` in
       bits ``128j+159:128j+32``
     - The number of the first ``count`` boundaries that are less than or
       equal to the field, unsigned. A 128-bit compare uses at most three
       boundaries, also when ``count`` is larger.
   * - Hash
     - Header only
     - The low ``count`` bits of the CRC-16 of the field (polynomial 0x2F15,
       computed like the other hashes over 32 or 128 bits)
   * - Leaf
     - Candidate ``j`` (0 to 3) in bits ``14j+45:14j+32``, as
       ``{valid, rule[12:0]}``
     - None, the walk ends
   * - Empty
     - Header only
     - None, the walk ends with a miss

A compare or hash instruction continues at column address ``base | i`` in
column ``own + 1 + skip``, where the root is column 0 and the search columns
are 1 to 8. The compiler keeps each child block aligned to a power of two at
least as large as the block, because the index is ORed into the base and not
added. A child past column 8 ends the walk with a miss. Column addresses and
banks work as for LPM nodes (see Search tables). A read of a bank that the
carve map does not give to the ACL returns zeros, which is an empty
instruction.

A leaf's valid candidates are read and checked. Its invalid candidates are
ignored, and a leaf without valid candidates is a miss. When several
candidates match, the lowest rule number wins, whatever their order in the
leaf.

For example, a root with selector 0x00 (32-bit field, key bytes 0 to 3),
kind compare, ``count`` 2, boundaries 0x0A000000 and 0x0B000000, ``skip`` 0
and ``base`` 0x0104 sends a key whose first four bytes are 10.1.2.3 to
address 0x0105 of column 1, a key below 10.0.0.0 to 0x0104 and a key at or
above 11.0.0.0 to 0x0106. With ``skip`` 2 the same children are in column 3.

Rule numbers and column addresses use only as many low bits as the table
needs, so at a reduced ``TABLE_SHIFT`` the rule table and the hit counters
ignore the upper bits of a rule number. Candidates are still compared, and
``res_acl_rule`` reported, with all 13 bits.

Errors
^^^^^^

The ACL reads made for a key are the column words its walk visits and the
rule words of its leaf's valid candidates. An uncorrectable error in any of
them turns the key's result into an error punt (see Results). Such a key is
not an ACL hit, and it is not counted. A key punted only for an error in
another table still counts its ACL hit, although its result shows none. The
root registers carry no check bits.

Hit counters
^^^^^^^^^^^^

Each lane counts, per rule, the keys of that lane that hit the rule, in a
48-bit counter (table 18). A key that hits is counted once, whatever its
action and whichever source decides it. At one hit per cycle and 425 MHz a
48-bit counter wraps after 2\ :sup:`48` / 425e6 s, or 7.6 days, which
leaves software ample time between reads, while 32 bits would wrap in ten
seconds. A counter that reaches 2\ :sup:`48` - 1 wraps to zero. Every counter
is zero after reset, before ``init_done``.

Software reads a counter with an indirect read of table 18 at the rule
number, which returns the count in ``IND_DATA0`` and ``IND_DATA1`` (bits
47:0). With ``IND_CTRL`` bit 24 set the read also clears the counter (read
and clear). On the operation path the clear flag of a table-18 read is
``data[0]``.

Reads and hits are ordered in one pipeline per lane, which takes one hit or
one counter read per cycle. A hit enters it when its key is at stage 34. A
read is performed in the first cycle after its request in which no hit enters
and no earlier read waits. The value returned contains every hit that entered before the
read and none that entered after it. A read and clear sets the counter to
zero in the same cycle, so each hit is in exactly one of the values that
successive reads and clears return, and no hit is lost. Seen from the ports,
the returned value contains the hits of every key of the lane whose result
was presented before ``IND_CTRL`` was written, and none of a key accepted
after ``IND_STATUS`` showed the data valid. Keys in between can fall on
either side.

A read waits for as long as hits enter in every cycle. Keys never stall, and
the counter RAM has a single read port, which every hit uses. So the wait is
not bounded by the counters themselves but by the key stream: a read is
performed at the latest in the first cycle of the lane with no key at stage
34 that hits (an idle cycle, a wave slot, or a key that misses or has the ACL
disabled). For example, under bursts of at most 256 back-to-back keys that
all hit, a read waits at most until its burst has passed stage 34, so up to
about 256 cycles plus the keys held in the lane's slip FIFO (up to 32).

Counter errors
""""""""""""""

Every counter word carries SECDED check bits like the table words. The word
is checked whenever the pipeline reads it from the RAM, for a hit or for a
read, and every hit, read and clear writes the word back with fresh check
bits. A corrected error is therefore repaired by the next operation on that
counter.

An uncorrectable word counts as zero, and the counter restarts from there:
a hit writes one, and a read or a read and clear returns zero, reports the
error and writes zero. When a hit finds the word uncorrectable, the counter
also remembers that it restarted, and the next read or read and clear of it
reports the error. Reports take the same path
as the other table reads:

.. list-table:: Error flags of a table-18 read
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Read result
   * - No error since the last read
     - The count, no error flag
   * - Corrected error in the word this read found
     - The count, corrected error (``IND_STATUS`` bit 1), reported on
       ``ecc_*`` as a corrected error of table 18
   * - The word this read found is uncorrectable, or the counter restarted
       after an uncorrectable word since the last read
     - The count since the restart (zero in the first case), uncorrectable
       error (``IND_STATUS`` bit 2), reported and logged as an uncorrectable
       error of table 18 at address ``rule``

A corrected error that a hit repairs is not reported. A read that takes its
value from an operation still in flight on the same counter does not read
the RAM, so it finds no error of its own. The counter words are not
scrubbed, because every read of a counter already writes it back.

Merging the sources
~~~~~~~~~~~~~~~~~~~

Each source either decides or not. LPM decides when its result is not a miss.
The exact-match engine decides on a hit whose result is not a miss. The ACL
decides on a hit whose action is not permit. The profile's three
``precedence`` entries name sources in order (``precedence[0]`` first, 0 for
an unused entry), and the first entry whose source decides gives the result.
A source that is not listed never decides.

An interval or exact-match result is 18 bits, a 2-bit kind above a 16-bit
value.

.. list-table:: Result kinds
   :header-rows: 1

   * - Kind
     - Code
     - Outcome
   * - Miss
     - 0
     - The source does not decide
   * - Path
     - 1
     - FIB walk from path-list entry ``value``
   * - Drop
     - 2
     - Status drop, reason route drop (LPM) or exact-match drop
   * - Receive
     - 3
     - Status CPU, queue ``value[3:0]``, reason receive

An ACL decision gives drop with reason ACL deny (action deny), a FIB walk from
``value`` (redirect), or status CPU with queue ``value[3:0]`` and reason ACL
CPU (to CPU).

Default unit
~~~~~~~~~~~~

When no source decides, the default unit answers with source 0 according to
the lane's result configuration word.

.. list-table:: Default modes
   :header-rows: 1

   * - Mode
     - Code
     - Outcome
   * - Hash
     - 0
     - Status CPU, reason default, queue ``queue_base | (cpu_hash[3:0] & m)``
   * - Round robin
     - 1
     - Status CPU, reason default, queue ``queue_base | (count & m)``, then
       the lane's 4-bit round-robin count advances by one
   * - Action
     - 2
     - The configured 18-bit action: miss and drop give status drop with
       reason default, receive gives status CPU with queue ``value[3:0]`` and
       reason default, path gives a FIB walk
   * - (reserved)
     - 3
     - As drop with reason default

Bit ``i`` of the queue mask ``m`` is set when ``queue_log2`` is greater than
``i``. The round-robin count is zero after reset and counts only the keys the
default unit answers in round-robin mode, in lane order. A key that is an
error punt because of a read other than those of its reverse-path check is not
answered by the default unit and does not advance the count (see Reverse-path
check for an RPF error).

FIB walk
~~~~~~~~

A FIB walk starts from a 16-bit path-list index ``p`` and uses the key's
16-bit ECMP hash ``h``. It reads the path list, the ECMP group, two member
rows, one protected pair and one adjacency, and picks a live member with fast
reroute:

#. Path-list entry ``p``. If it is not valid the result is drop with reason
   bad path.
#. ECMP group ``group`` of the path-list entry. If it is not valid the result
   is drop with reason bad group.
#. The row mask ``m`` has bit ``i`` set when ``rows_log2`` is greater than
   ``i`` (7 bits). The hashed row offset is ``o = h[6:0] & m``. The partner
   distance is ``d = h[15:9] & m``, except that ``d`` is the highest set bit
   of ``m`` when ``h[15:9] & m`` is zero and ``m`` is not. The partner row
   offset is ``o ^ d``. The hashed row ``base_row | o`` and the partner row
   ``base_row | (o ^ d)`` are read together. For a group of one row
   (``m = 0``) only the hashed row is read.
#. The candidates are, in this order, the slots ``(h[8:7] + k) mod 4`` of the
   hashed row for ``k`` = 0 to 3, then the same slots of the partner row. A
   group of one row has only the first four.
#. A candidate is alive when its slot is valid and either its primary bit is
   up or ``backup_valid`` is set and its backup bit is up, where a bit is the
   liveness map bit that the slot names (see Liveness). An invalid slot is a
   dead candidate.
#. The hashed member is the first valid candidate. If no candidate is valid,
   the result is drop with reason bad member.
#. If the hashed member is alive it is chosen. Otherwise the alive candidate
   with the highest score is chosen, the earlier one on a tie. If no
   candidate is alive, the both-down policy decides (below).
#. The chosen candidate's pair gives the adjacency: ``primary_adj`` when its
   primary bit is up, ``backup_adj`` otherwise.
#. The adjacency word is returned in ``res_adj_data``.

A successful walk gives status forward, reason none, ``res_path = p``,
``res_adj_index``, ``res_adj_data``, ``res_member = {row offset, slot}`` of
the chosen candidate (``o`` or ``o ^ d``), and ``res_backup`` set when the
backup adjacency was used. A failed walk sets ``res_path`` and leaves the
adjacency, member and backup fields 0.

.. list-table:: Both-down policy (fast-reroute configuration, table 25)
   :header-rows: 1

   * - Policy
     - Code
     - Outcome when no candidate is alive
   * - Drop
     - 0
     - Status drop, reason both down
   * - Punt
     - 1
     - Status CPU, reason both down, queue 0
   * - Keep
     - 2
     - The hashed member's ``primary_adj`` as if its primary were up, with
       ``res_backup`` 0
   * - (reserved)
     - 3
     - As drop

The score of a candidate is an 8-bit mix of ``h`` and the candidate's
``pair`` index. With ``c`` the CRC-16 (polynomial 0x1021, as the other hashes)
of the 30-bit message ``{h[15:0], pair[13:0]}``, ``hi = c[15:8]``, ``lo =
c[7:0]`` and ``rotl(x, n)`` an 8-bit left rotation:

* ``t = (hi + lo) mod 256``
* ``u = t ^ rotl(t, 3) ^ rotl(lo, 5)``
* ``score = (u + rotl(hi, 1)) mod 256``

For example, ``h = 0x1234`` and ``pair = 0x0056`` give ``c = 0x89C9``,
``t = 0x52``, ``u = 0xF9`` and score 0x0C. Because the score depends only on
the flow and the pair, a member that dies moves only the flows that were
using it, and they spread over the alive candidates.

The reads made for a walk are the path-list entry, the group, both member
rows (the hashed row from member copy 0 and the partner row from member copy
1, only the first for a group of one row), the chosen candidate's pair (also
under the keep policy) and the adjacency. An uncorrectable error in any of
them makes the result an error punt. No pair or adjacency is read when the
walk fails or the drop or punt policy applies.

Each lane pulses its failover statistic once for every forward result whose
walk used a backup adjacency or chose a candidate other than the hashed
member.

Reverse-path check
~~~~~~~~~~~~~~~~~~

The reverse-path check looks up the key's source address in a second set of
range trees, the RPF trees, and checks that the route found for the source
could carry traffic arriving on the key's ingress port. It runs beside the
destination lookup in the same cycles, so every key still takes one cycle of
its lane and its result still comes 72 cycles after the key, with the check
on or off.

The profile's ``rpf_mode`` turns the check on. With mode off (0, or the
reserved code 3) the key makes no RPF column, map or set read, its verdict is
"not checked", and its result is as if the check did not exist. With mode
loose (1) or strict (2):

#. The RPF address is taken from the header exactly as the LPM address, but
   starting at header byte ``rpf_offset``: 4 bytes (IPv4) or 16 bytes (IPv6),
   the first byte most significant, bytes past the end reading as zero. The
   family is the profile's ``lpm_v6``, also when ``lpm_en`` is 0.
#. The address is looked up in the RPF tree of the key's VRF and family.
   Its root is the VRF's word in the RPF IPv4 root table (27) or RPF IPv6 root
   table (28), and its other nodes sit in the search-column banks that the
   carve map gives to RPF use. Nodes have the format of Search tables and are
   walked by the same rules, so the answer is the interval result of the
   address, or a miss. A read of a bank not owned by RPF returns an empty node,
   which ends the walk with a miss.
#. A miss, drop or receive result fails the check.
#. A path result with value ``p`` reads entry ``p`` of the RPF map (table
   29). The entry holds ``valid``, a ``default`` flag and an RPF set index
   ``s``. The check fails when ``valid`` is 0, or when ``default`` is 1 and
   the profile's ``rpf_allow_default`` is 0. Otherwise the loose check
   passes.
#. The strict check also reads entry ``s`` of the RPF set table (table 30),
   a 256-bit mask of ingress ports, and passes only when bit ``key_port`` of
   the mask is 1.

The map and set indices use as many low bits as the table's depth needs, like
the other FIB indices. A path-list index names both the FIB walk of a
destination and the RPF map entry of a source, so rewriting path-list entry
``p`` and RPF map entry ``p`` in one commit moves the forwarding and the check
of every prefix that uses ``p`` at the same epoch. Software gives the default
route a path list of its own, so that only its map entry carries the
``default`` flag. For example, with map entry 7 = {valid 1, default 0, set 3}
and bit 5 of set 3 set, a key from port 5 whose source lies in a prefix with
path result 7 passes both modes, and the same key from port 6 passes loose and
fails strict.

The reads made for the check are both RPF root words of the key's VRF, the RPF
column nodes its walk visits, the map entry (only for a path result) and the
set entry (only in strict mode, and only when the map entry is readable,
valid, and not a ``default`` entry that the profile disallows). Only keys with
the check on make these reads, except the two RPF root words, which are read
for every key because the profile is not yet known at stage 0. An
uncorrectable error in a read made for the check gives the verdict error.
The walk, the map read and the set read go on after such an error with the
word as it was read, so they can make further reads whose errors are counted
and logged, but the verdict stays error. An
error in an RPF root word of a key with the check off is counted and logged
like any other (see Error reports) but does not change that key's result.

.. list-table:: RPF verdicts (``res_rpf_verdict``)
   :header-rows: 1

   * - Verdict
     - Code
     - Meaning
   * - Not checked
     - 0
     - The profile's mode is off
   * - Passed
     - 1
     - The check passed
   * - Failed
     - 2
     - The check failed
   * - Error
     - 3
     - A read made for the check was uncorrectable

The verdict is applied to the result after the precedence merge, the default
unit and the FIB walk, in this order:

#. A result that is an error punt because of any other table read stays an
   error punt. A verdict of error also makes the result an error punt (status
   3, reason 10).
#. Otherwise a result with status drop keeps its status, reason and fields.
#. Otherwise a failed check takes the profile's ``rpf_action``. Drop (0, or
   the reserved code 3) gives status drop with reason RPF drop (12). Punt (1)
   gives status CPU with reason RPF punt (13) and queue ``rpf_queue``, and a
   drop sets the queue to zero. In both cases the adjacency index, adjacency
   word, member and backup fields are zero, and the source, path and ACL
   fields keep the values of the result before the check. Mark (2) leaves the
   result as it was.
#. A passed check, or a key with the check off, leaves the result as it was.

So a forward result, a CPU result of any reason (receive, ACL CPU, default
unit, both down) and an ACL redirect all take the action of a failed check,
while an ACL deny, a route drop or a walk that failed keeps its drop. Every
result carries its verdict in ``res_rpf_verdict``, error punts included. The
failover statistic counts only results that stay forward. Because the
round-robin count of the default unit advances at the merge, before the
verdict is known, a key that the default unit answers in round-robin mode
advances the count also when an RPF error later makes its result an error
punt. In the same way the exact-match, stash and ACL hit counts and the rule's
hit counter of such a key are those of its lookups, because they are counted
before the verdict is known.

Each lane counts keys checked (verdict passed, failed or error) and keys
failed (verdict failed) in lane counters B. A key is counted before its result
is presented, so a snapshot can hold keys whose results are still in the
lane, and once every result has been taken the counts agree with the verdicts
of the results.

A key whose VRF binding read is uncorrectable has no reliable profile. It is
an error punt whatever its profile, and it is treated as having the check off:
verdict not checked, no RPF column, map or set read, and no count.

The check sees only the RPF trees. A route that software keeps elsewhere, such
as a host route in the exact-match table, takes part in the check only if
software also puts its prefix into the RPF tree. An RPF leaf normally names
the path list of the longest matching route. Software may merge adjacent RPF
intervals whose path lists have equal RPF map entries (valid, default flag and
set) into one interval naming one of those path lists, which saves leaves in
the RPF tree. The merged interval then follows the map entry of the path list
it names, so software must split it again before it writes map entries that
make the merged path lists differ.

Results
~~~~~~~

.. list-table:: Status codes
   :header-rows: 1

   * - Status
     - Code
   * - Forward
     - 0
   * - Drop
     - 1
   * - CPU
     - 2
   * - Error punt
     - 3

.. list-table:: Reason codes
   :header-rows: 1

   * - Reason
     - Code
   * - None (forward)
     - 0
   * - Default unit
     - 1
   * - Route drop
     - 2
   * - Receive
     - 3
   * - ACL deny
     - 4
   * - ACL CPU
     - 5
   * - Bad path
     - 6
   * - Bad group
     - 7
   * - Bad member
     - 8
   * - Both down
     - 9
   * - Uncorrectable table error
     - 10
   * - Exact-match drop
     - 11
   * - RPF drop
     - 12
   * - RPF punt
     - 13

Source codes are 0 for the default unit or an error punt, 1 for LPM, 2 for
exact match and 3 for ACL. A result field that its outcome does not set is
zero. When any table read made for the key returns an uncorrectable error, the
result is an error punt (status 3, reason 10) and every field other than the
tag, epoch, status, reason and RPF verdict is zero. The reads made for a key are its VRF's
binding and both its IPv4 and IPv6 root words (whatever its profile, and also
with LPM disabled), the column nodes its walk visits, the FIB words its
walk uses, and, when its reverse-path check is on, the reads made for the
check.

Updates
-------

The update stream carries messages. Each message starts with a header beat and
ends with the beat that has ``upd_tlast`` set. Data beats carry a table word
least significant beat first (beat 0 holds word bits 63:0), and a word shorter
than its beats is zero-extended.

.. list-table:: Header beat
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 63:60
     - ``kind``
     - Message type
   * - 59:55
     - ``table``
     - Table identifier
   * - 54:52
     - ``beats_m1``
     - Data beats per word, minus one
   * - 51:32
     - ``addr``
     - First word address
   * - 31:16
     - ``count``
     - Word count minus one (burst and fill), or in-place writes (commit)
   * - 15:0
     - ``aux``
     - Message-specific, ignored where not used

.. list-table:: Message types
   :header-rows: 1

   * - Kind
     - Code
     - Body
   * - Write
     - 0
     - One word at ``addr``. ``count`` must be 0. ``beats_m1 + 1`` data
       beats follow.
   * - Burst
     - 1
     - ``count + 1`` words at consecutive addresses from ``addr``, each in
       ``beats_m1 + 1`` data beats.
   * - Fill
     - 2
     - ``count + 1`` words at consecutive addresses from ``addr``, all set to
       the one word in the ``beats_m1 + 1`` data beats that follow.
   * - Exact-match insert
     - 3
     - Table must be 14 and ``beats_m1`` 5. Beats 0 to 4 hold the key (bits
       295:0 used), beat 5 holds the 18-bit result in bits 17:0, the key class
       in bits 19:18 and the double-width flag in bit 20.
   * - Exact-match delete
     - 4
     - Table must be 14 and ``beats_m1`` 4. Beats 0 to 4 hold the key,
       ``aux[1:0]`` the key class and ``aux[2]`` the double-width flag.
   * - Commit
     - 5
     - Ends the batch. ``count`` gives the number ``n`` of in-place writes,
       0 to 16, and ``n`` complete write messages (header and data beats)
       follow inside the commit. ``table``, ``addr`` and ``beats_m1`` are
       ignored. Only the last beat of the commit carries ``upd_tlast``: the
       commit header when ``n`` is 0, otherwise the last data beat of the last
       write. The writes inside a commit carry none.
   * - Exact-match repair
     - 6
     - Table must be 14 and ``beats_m1`` 0. ``aux[1:0]`` names the
       exact-match table and ``addr`` the slot. The one data beat is ignored.

Exact-match updates
~~~~~~~~~~~~~~~~~~~

Insert, delete and repair messages change the exact-match tables and the
stash. They are not shadow writes: every change they make to what a lookup can
find is published by the in-place writes of their batch's commit, so a batch
of inserts and deletes takes effect atomically in each lane, together with the
batch's own in-place writes. The insert engine handles the messages one at a
time in stream order, and the messages of a batch see the effect of the
earlier messages of the same batch. For example, a batch that deletes key
``A`` and then inserts ``A`` again leaves ``A`` present with the new result,
unless the insert fails. The stash entry that the delete frees is not reused
before the commit completes, so a key replaced this way in a full stash is
then absent. A batch that inserts ``A`` and then deletes it leaves ``A``
absent.

To make room, an insert may move existing entries to their alternative slots
before the commit. Moves are ordinary writes to both lanes and never change
the answer of a lookup: an entry is written at its new slot before its old
slot is overwritten, so a key that is present before and after a move hits
at every moment, possibly in two slots with the same result for a while.

.. list-table:: Exact-match messages
   :header-rows: 1
   :widths: 14 86

   * - Message
     - Effect at the batch's commit
   * - Insert
     - If the key (with its class and width) is present, its result is
       rewritten. Otherwise the key is added to one or two table slots, or to
       the stash, or the insert fails (see below).
   * - Delete
     - Every copy of the key is removed from the tables and from the stash.
       A delete of an absent key changes nothing and is not counted.
   * - Repair
     - Slot ``addr`` of table ``aux[1:0]`` is written in both lanes. A
       readable, consistent entry is written back unchanged, and anything
       else is cleared (see Repairs below). The index is the low bits of
       ``addr`` that the table's depth needs.

A key is present when a table slot or a stash entry holds it with the same
key class and width. Bits 135:0 of a single-width key are ignored, as in the
lookup. A double-width key is present in the tables only as a
pair of halves that name each other, as the lookup requires. Each key is
counted once, whether it sits in one slot, two halves or the stash.

Insert placement
^^^^^^^^^^^^^^^^

A single-width key goes to the first free slot among its four hash slots
(lowest table first). When all four are taken, the engine searches for a path
of moves that ends in a free slot and moves at most ``KICK_BOUND`` entries
(10 after reset, and values above 16 act as 16). With ``KICK_BOUND`` 0 no
entry is moved. When no such path
is found the key goes to a free stash entry. The engine takes the bound with
each message, so a write of ``KICK_BOUND`` applies from the next message that
the engine takes and never to one that it is working on.

The search is a walk that goes on from one occupant at a time. Its first
step reads the four slots of every movable occupant of the key's slots, and
each later step reads those of every movable occupant found in the step
before. The walk ends at the first free slot that a step finds. Otherwise it
goes on from one occupant of the step, and only when the next step could
still end within ``KICK_BOUND``. That occupant is taken in turn by table,
starting at table 0 after reset and moving on by one table with every step
that the walk goes on from. Paths through the other occupants of the step
are not searched, so every path of one move is found, but a longer path can
be missed and the key then goes to the stash.

For example, let single-width key ``K`` find the halves of double-width key
``L`` in its slots in tables 0 and 1, and those of double-width key ``H`` in
tables 2 and 3. ``H``'s slot in table 0 holds a single with a free slot of
its own, and every path through ``L`` moves three entries. At ``KICK_BOUND``
2 a walk that goes on from ``L``'s half in table 0 sends ``K`` to the stash,
although moving the single and then ``H``'s half would free a slot of ``K``.
At ``KICK_BOUND`` 3 either occupant gives a path.

A double-width key needs two of its four slots, in two different tables, and
its half 0 goes to the lower of the two tables (a later move may change
that). It takes the two lowest free slots. When exactly one is free, it keeps
that one and frees a second with one path of moves that starts from one of
its other three slots, as a single does. When none is free, it frees two
slots with two paths: the first starts from any of its four slots, the second
from one of its slots in the three tables other than the first path's. Both paths are found before anything is
moved, they write no slot in common, and together they move at most
``KICK_BOUND`` entries, so with ``KICK_BOUND`` 1 a double-width key with no
free slot goes to the stash. When the slots it needs cannot be had, it goes to
the stash.

A path moves valid single-width entries and halves of double-width entries,
and each moved half counts as one entry against ``KICK_BOUND``. A half moves
only to its key's slot in a table other than its own and its partner's, so
the key keeps one half in each of two tables. The engine moves a half only
when the slot its link names holds a valid double-width half of the same
class with the other ``half`` value whose link names the first half's slot
back, the two halves sit at their key's hash indexes, and neither slot is
locked, reads with an uncorrectable error or is already on the path.
Otherwise the half stays in place and its slot is not free. To learn the
whole key, the engine reads the partner with a quad read of its own, which
reads the slot that the link names in the partner's table and, in the other
tables, slots that the same message has read before.

A moved entry is written at its new slot with an ordinary write to both
lanes before its old slot is overwritten. For a half, that write keeps its
link, and the next operation the engine sends is an ordinary write of the
partner, to both lanes, unchanged but for a link that names the half's new
slot. The half's old slot is overwritten only after that, by the next move of
the path or by the commit that publishes the new key there. In each lane the
key therefore hits through the old pair until the partner's write, and
through the new pair from then on, with the same result, and the old half,
whose partner no longer names it, never hits. Moves, halves and partner
rewrites included, add no in-place write to the commit (see Commit writes
and locks). They stay when the batch is aborted, and the slots that the new
key would have taken are then cleared (see Ordering).

A walk does not take a slot that is already on its path, among the key's own
four slots or in the step it is expanding, either as the free end or as an
entry to move, and neither does it take the partner slot of a half on its
path or, in a second path, the free end of the first. Locks are checked as
each read returns, so a lock can go in the middle of a walk, but the walk
never goes back to a slot it has passed. Without this rule a walk that comes
back to its own path could plan two entries into one slot.

A slot whose read is uncorrectable and a slot that is locked (see below) are
never moved and are not free, and a half whose partner's slot is either is
not moved. A read is uncorrectable in a table when both lanes' copies of the
slot are (see Waits of an insert). An uncorrectable slot met by any
exact-match message, a partner's slot read by a walk included, sets bit 29 of
the batch's completion record, and software heals it with a repair message.

An insert of a new key fails when the stash has no free entry or the key's
class has reached its limit. A rewrite of a key held in the stash needs a
free stash entry as well (see Commit writes and locks) and fails without one.
A failed insert changes nothing, so the key keeps its old result. A stash
entry is free when it is valid in neither lane and not reserved by a message
whose commit has not completed.

Class limits
^^^^^^^^^^^^

Table 26 holds four class limit words, word ``c`` for key class ``c``:
``limit[16:0]`` and ``enable`` at bit 17. The words are written with write,
burst and fill messages outside a commit and are zero after reset (no limit).
They are not table words of a lane: a limit word takes effect for the
exact-match messages that follow it in the stream, and a commit does not
change it. An insert of a new key fails while ``enable`` is set and the
class holds ``limit`` keys or more. The class counts include the keys added
and removed by earlier messages of the batch, and a batch that is aborted
leaves them as they were before it. A repair that clears a valid half,
which it does only when the half fails the checks of Repairs, subtracts one
from that half's class. A repair that keeps its entry, or that clears a slot
whose read is uncorrectable and which the open batch does not write, changes
no count.
A write of table 26 inside a commit is malformed with code 8.

Repairs
^^^^^^^

A repair names one slot, table ``t`` at index ``i``, and writes it in both
lanes with fresh check bits. Its purpose is to heal a damaged copy, so it
never removes an entry that can still be read and is consistent. Its quad
read reads index ``i`` in all four tables. The contents of the slot are taken
from the batch view (see Commit writes and locks), so a slot that an earlier
message of the open batch writes is judged by that write, and any other slot
by its read. The repair then writes the slot as follows.

.. list-table:: What a repair writes
   :header-rows: 1
   :widths: 40 40 20

   * - Named slot, in the batch view
     - Write to the named slot
     - Record bits
   * - Read uncorrectable, and not written by the open batch
     - Cleared, no partner read
     - 29 and 30
   * - Not valid
     - Written empty
     - None
   * - Valid single-width entry
     - Written back unchanged
     - None
   * - Valid double-width half, partner passes every check below
     - Written back unchanged
     - None
   * - Valid double-width half, partner read uncorrectable and not written
       by the open batch
     - Written back unchanged
     - 29
   * - Valid double-width half, any other check fails
     - Cleared
     - 30

A repair never writes the partner slot, and a repair that writes its entry
back changes no class count and leaves its key present. For a valid
double-width half, its ``partner_table`` ``u`` and the low bits of its
``partner_index`` ``j`` name the partner slot, and the engine reads it with a
second quad read (index ``j`` in table ``u``, index ``i`` in the other
tables). The half is kept when every one of these holds:

* ``u`` differs from ``t``.
* The partner's read of table ``u`` is not uncorrectable, or the open batch
  writes the partner slot.
* The partner entry, taken from the batch view, has ``valid`` 1, ``wide`` 1,
  the named half's ``key_class``, the other ``half`` value,
  ``partner_table`` equal to ``t`` and ``partner_index`` equal to ``i``
  (all 14 bits, so the upper bits must be zero at reduced depth).
* The two halves form one key that sits in both slots. With ``h0`` the
  ``key`` of the half with ``half`` 0 and ``h1`` that of the half with
  ``half`` 1, bits 159:136 of ``h1`` are zero, and the 296-bit key
  ``{h0, h1[135:0]}`` has ``index[t]`` equal to ``i`` and ``index[u]`` equal
  to ``j`` (see Hashes).

The last two are the checks of a pair that a walk makes before it moves a
half, so a pair that a lookup can hit always passes them. A half that fails
one of them is an orphan, which never hits, and the repair clears it. When
the partner's read is uncorrectable, the pair cannot be judged, so the named
half is kept and software repairs the partner slot first. A named slot whose
read is uncorrectable, and which the open batch does not write, is cleared
alone because its contents and its link cannot be trusted.

Bit 30 of the completion record is set when a repair of the batch cleared
its slot alone although the slot read uncorrectable or held a valid
double-width half. A half may then be left in the tables without a partner.
It never hits, and software finds it with indirect reads of table 14 and
clears it with a repair of its own. Until then its key still counts against
its class, also when the key is inserted again, and the repair of the orphan
takes that count off. A second repair of the same slot in the batch finds it
empty in the batch view and changes no count. A repair that keeps its entry
and one of an empty slot leave bit 30 clear. Software that must know whether
a slot still holds a key reads it with an indirect read of table 14.

For example, lane 0's copy of table 1 at index 7 holds single-width key
``A`` and has a double-bit error, which ``ECC_LOG`` records. An insert of
``K`` in a later batch walks, moves ``A`` to table 2 at index 9 and publishes
``K`` at table 1 index 7, both writes in both lanes with fresh check bits.
When software then repairs table 1 at index 7, the read is clean and shows
``K``, so the repair writes ``K`` back and ``K`` stays present with its
count unchanged. Had the insert not come first, the repair would have found
``A`` in lane 1's clean copy and written it back to both lanes, which heals
lane 0's copy.

Double-width key ``B`` has half 0 in table 0 at index 0x0040 and half 1 in
table 2 at index 0x0123. Both lanes' copies of the table 0 slot are damaged,
so a repair of table 2 at index 0x0123 finds its partner uncorrectable,
keeps its half and sets bit 29. A repair of table 0 at index 0x0040 then
clears that slot alone and sets bits 29 and 30, without changing a count.
The half in table 2 is now an orphan. A second repair of table 2 at index
0x0123 finds its partner slot empty, clears the half, sets bit 30 and
subtracts one from ``B``'s class. When single-width key ``X`` has been
published at table 0 index 0x0040 in between, the second repair finds ``X``
there (``wide`` 0) and likewise clears only its own slot, so ``X`` stays.
The same holds when the insert of ``X`` and the repair are in one batch,
where the batch view shows the pending publish of ``X``.

A pending publish or clear of an earlier batch whose commit has not
completed (a walk's publish, for example) locks its slot, but it does not
hold a repair back. Its wave is ahead of the repair's quad reads in every
lane's queue (see Ordering), so whichever lane answers shows the slot as that
commit leaves it, and a repair that writes that entry back writes what the
commit left. A slot that the open batch writes is judged by the batch view,
as above. For example, when an insert earlier in the batch has moved ``B``'s
table 2 half to table 3 and will publish a new single-width key at table 2
index 0x0123, a repair of table 2 at index 0x0123 sees that single and keeps
it, and its write merges with the pending publish and carries the same
word. A repair of table 0 at index 0x0040 reads the rewritten link, because
the partner rewrite is an ordinary write queued ahead of the repair's quad
reads, follows it to table 3 and keeps its half.

Commit writes and locks
^^^^^^^^^^^^^^^^^^^^^^^

Every change that the exact-match messages of a batch publish is an in-place
write of the batch's commit, added to the ``n`` writes that the commit
message carries.

.. list-table:: In-place writes of exact-match messages
   :header-rows: 1

   * - Message
     - In-place writes
   * - Insert of a new key
     - One per half (1 or 2), or one stash valid bit set
   * - Insert of a present key
     - One per half, or two for a stash key (a new stash entry is set and the
       old one cleared)
   * - Delete
     - One per copy or half cleared, and one per stash entry cleared
   * - Repair
     - One (the named slot, written back or cleared)

Writes to one slot merge, so a slot is written at most once per commit. A new
key may take a slot whose clear is pending in the same batch, and its publish
then replaces the clear, so a delete followed by an insert can cost one write
instead of two. When
the batch's exact-match writes ``e`` and the commit's ``n`` exceed 16 in all,
the commit is malformed with code 7 and the batch is aborted. The record's
in-place write count is ``n + e`` for an applied commit.

The engine keeps the batch's exact-match writes in a list of 16, which is
also the batch's lock table. Before a message moves an entry or changes a
table slot, a stash entry or a class count, the engine counts the writes of
that message to slots and stash entries that the batch does not write yet.
When these would take ``e`` above 16, the batch will be aborted, so that
message and every later insert, delete and repair of the batch are not
performed. They move no entry, change no table, stash entry or class count,
are not counted in the completion record and pulse no statistic. The commit
is then malformed with code 7 whatever its ``n``. Entries moved by earlier
messages stay, and their old copies are cleared after the aborted commit as
in any aborted batch. Bit 29 still reports what the reads before that point
met, those of the message that was not performed included. For example, a
batch of 20 inserts of new single-width keys that all find a free slot
performs the first 16, and its aborted record counts 16 inserts that
succeeded.

The same holds for the key that was just deleted: a delete and an insert of
one key in a batch can publish the key again in the slot it was cleared from.
The cuckoo move model (Decisions) keeps that slot locked instead. Both are
safe, because the commit writes the slot once, with the key and its new
result.

A slot with a pending in-place write is locked from the message that queued
the write until the completion record of its commit is pushed. A locked slot
is never moved and never chosen as a free slot. The record's place in the
completion FIFO is taken when the commit message is accepted, so the record
is pushed as soon as the commit has taken effect in both lanes, whether or not
software has read the records before it. Draining the FIFO therefore never releases a
lock or a stash entry. It only lets the next commit header in, and a pop
delays a push by one cycle.

Presence, rewrites and deletes use the batch view. It is the tables' data as
the quad read returns it (see Waits of an insert), with the pending in-place
writes of the open batch applied on top in message order. A delete clears every slot where the batch
view shows its key, and an insert of a present key rewrites those slots. For
example, insert ``X`` moves ``A`` out of a slot and will publish ``X`` there.
The lanes then hold ``A`` in both slots, but the batch view shows ``X`` in the
old one, so a later insert of ``A`` in the batch rewrites only ``A``'s new
slot, a delete of ``X`` turns the publish into a clear (which also removes
the copy of ``A`` left there), and a second insert of ``X`` rewrites the
pending publish. Only the open batch counts here. A publish of an earlier
batch whose commit has not completed is ahead of the delete in every lane's
queue, so the delete clears that slot although it is still locked.

A stash entry is written in the stash register array while it is invalid in
both lanes, and its valid bit is set in each lane by the commit. A stash
result is never rewritten in place once the entry can be valid in a lane,
because a lane still at the older epoch would see the new result. The engine
writes the key with its new result into a free entry, and the commit sets the
new entry and clears the old one. An entry set by the open batch is still
invalid in both lanes, and its data are changed at once. A stash entry stays
in use from the moment it is taken until its clear has completed in both
lanes, or until an abort drops the commit that would have set it. A cleared
stash entry is reused only after the completion record of the clearing
commit.

Ordering
^^^^^^^^

The commit message of a batch waits until the engine has finished every
exact-match message before it, and an exact-match message waits while the
engine works on the previous one. The beat that waits is held at the
stream's decode stage, and up to two more beats are accepted into the input
buffer behind it before ``upd_tready`` goes low. The last beat of a short
commit can therefore be accepted before the engine has finished. Moves of a batch
are performed in each lane before its commit, and in each lane every
exact-match operation is performed in queue order. A commit write to any of
the four tables that is waiting for its slot therefore holds the ordinary
operations and quad reads of all four, not only those of its own table. An
insert reads the tables only in cycles that no key uses, so keys are never
delayed by it.

Waits of an insert
^^^^^^^^^^^^^^^^^^

The engine reads the tables with quad reads, which are queued in both lanes.
Each lane performs its copy in a cycle in which no key of that lane reads an
exact-match table, after every earlier operation of its own queue. The engine
goes on with the answer of the lane that performs the read first (lane 0 when
both do so in the same cycle) and drops the other lane's answer, unless the
first answer has an uncorrectable error (see below). So a key burst in one
lane does not stop the engine while the other lane has free cycles. The copy
in the slower lane is still performed there, in queue order.

.. list-table:: What an insert waits for
   :header-rows: 1
   :widths: 28 72

   * - Step
     - Waits for
   * - Home read, each walk read, a repair's partner read
     - A free exact-match cycle in either lane, after that lane's earlier
       operations
   * - Moves
     - Room in both operation queues. Each move is then performed in each
       lane in a free exact-match cycle of that lane
   * - Decision, and the next message
     - The answers of the message's quad reads, each from both lanes when
       the first has an uncorrectable error
   * - Completion record
     - The commit wave in both lanes. In each lane the wave follows every
       earlier operation of that lane, which includes its copies of the quad
       reads (also those that the other lane answered) and the moves, so it
       waits for free exact-match cycles in both lanes

For a batch whose exact-match messages move no entry (each key finds a free
slot, goes to the stash or is already present, or the message is a delete or
a repair) the waits are bounded as follows. Let ``c`` be the cycle in which
the commit message's last beat is accepted and ``m`` the number of
exact-match messages in the batch, where a repair that reads its partner
counts twice. Let ``e`` be the cycle in which the last
key is accepted of the latest burst, on either lane, that is still in
progress at cycle ``c + 24m``, or ``c + 24m`` when no burst is. The
completion record is then pushed no later than cycle ``max(c + 24m, e) +
100``. This holds for a batch without shadow writes whose quad reads find no
uncorrectable error, when no earlier commit is outstanding at ``c``, the
completion FIFO has room for the record, and each burst is followed by at
least 16 cycles in which the lane accepts no key. Shadow writes of the batch
are performed in each lane before its commit wave, one word per free cycle,
so each word adds at least one cycle (a fill of 4,096 words delays the
record by 4,096 cycles or more).

The 24 cycles per message are the engine's own time once either lane has a
free cycle. So with one lane taking an exact-match key in every cycle and the
other lane idle, the engine decides each message within 24 cycles, and only
the completion waits for the end of the busy lane's burst. Under the offered
load of the targets (both lanes at 0.7 keys per cycle in bursts of at most
256 back-to-back keys), a batch of one such insert completes within
``24 + 256 + 100 = 380`` cycles of ``c``.

For example, a batch of one insert whose commit's last beat is accepted in
cycle 1,000, while lane 0 takes a key in every cycle from cycle 990 to cycle
1,245 and lane 1 is idle, completes by cycle 1,345. The same batch sent to an
idle block completes by cycle 1,124.

A batch whose inserts walk has a bound of the same form with two more terms,
because the engine spends time on every walk step and each lane must perform
its own copies of the walk reads and the moves before its commit wave. Let
``s`` be the number of walk steps that the batch's inserts take and ``v`` the
number of entries they move plus the partner rewrites of the moved halves. An
insert at kick-out bound ``B`` takes at most ``B`` steps over its one or two
walks and moves at most ``B`` entries, so it adds at most ``B`` to ``s`` and
``2B`` to ``v``. A step reads the slots of each frontier member with one quad
read, at most four, and when the frontier holds halves their partners are
read first, at most four more, so a step issues at most 8 quad reads. With a
lane free to answer, each of these two rounds takes the engine at most 21
cycles (two per read issued and 13 for the last answer and its evaluation), so
a step takes at most 42 cycles, and each move or partner rewrite takes one
more.

Let ``d = c + 24m + 42s + v``, and let ``e`` be the cycle in which the last key
is accepted of the latest burst, on either lane, that is still in progress at
cycle ``d``, or ``d`` when no burst is. Let ``f`` be the first cycle by which
each lane has had ``2(m + 8s + v)`` cycles in which it accepts no key, counted
from ``max(d, e)``. The completion record is then pushed no later than cycle
``f + 100``. These cycles let a lane that was in a burst catch up. It
performs its copies of the batch's quad reads and its moves, at most
``m + 8s + v`` operations, one in every two cycles in which no key reads the
exact-match tables, and its commit wave follows them. This holds
under the conditions of the first bound and when, in addition:

* the batch is not aborted,
* the batch's operations fit in a lane's operation queue
  (``m + 8s + v <= 128``), so the engine never waits for room,
* a lane starts a burst only while the other lane has accepted no key for at
  least ``2(m + 8s + v)`` cycles, so the other lane has caught up and answers
  every quad read at once.

When no burst follows within ``2(m + 8s + v)`` cycles, ``f`` is
``max(d, e) + 2(m + 8s + v)``. With bursts of 256 keys separated by only the
16 idle cycles that the first bound assumes, ``f`` is at most
``max(d, e) + 272 ceil((m + 8s + v) / 8)``.

For example, at the default ``KICK_BOUND`` of 10 a batch of one insert that
walks ten steps with halves in every frontier has ``s = 10`` and at most
``v = 20``, so ``d = c + 24 + 420 + 20 = c + 464`` and the lanes have at most
``1 + 80 + 20 = 101`` operations to catch up. If lane 0 is in a burst at cycle
``d`` and lane 1 is idle, ``e`` is at most ``d + 255``. The record is then
pushed by ``c + 464 + 255 + 202 + 100 = c + 1,021`` when lane 0 stays idle
after its burst, and by ``c + 1,277`` under the offered load, where 256 keys
are followed by about 110 idle cycles and lane 0 needs two such gaps. A
single-width insert that walks two steps and moves two entries has
``d = c + 110`` and ``2(1 + 16 + 2) = 38`` cycles to catch up.

With bursts on both lanes at once, the engine can wait for either lane, and a
lane that leaves its burst answers a new quad read only after its backlog.
The record is still bounded, because a lane whose queue is empty has
performed every quad read issued so far, so the engine is then busy with its
own work and waits for no answer. Let ``a`` be the cycle in which the first
beat of the batch's first exact-match message is accepted. From ``a`` on,
until a lane has performed its operations of the batch, each cycle in which
the lane accepts no key goes to an operation (two cycles each, at most
``2(m + 8s + v)`` in all), to the engine's own time (at most
``24m + 42s + v``), or to the beats of the next message (at most 7 per
message). Let ``g`` be the first cycle by which each lane has had
``33m + 58s + 3v + 16`` cycles in which it accepts no key, counted from
``a``. The completion record is then pushed no later than cycle
``max(c, g) + 100``. The 16 cycles allow for the commit wave of the previous
batch, which can still hold a lane's keys back by up to 16 cycles. This holds
for any bursts, under the conditions of the first bound and when, in
addition:

* no earlier commit is outstanding at ``a``,
* the batch is not aborted,
* the batch's operations fit in a lane's operation queue
  (``m + 8s + v <= 128``),
* the rest of the batch, up to the commit's last beat, is offered back to
  back from ``a``,
* no other operation enters a lane's queue meanwhile. An indirect read, or a
  scrub write-back of a corrected exact-match word, counts as one more
  operation of its lane, and a scrub read takes none.

Under the offered load every burst of at most 256 keys is followed by at least
16 idle cycles, so any 272 consecutive cycles give a lane at least 16 cycles
without a key, and ``g`` is at most
``a + 272 ceil((33m + 58s + 3v + 16) / 16)``.

A batch whose operations do not fit in the queue can also hold the engine
back for room in a lane that is 128 operations behind, while the other lane
idles. Only one lane can be idle for that reason within any 512 cycles, so
under the offered load, in every 272 cycles, one lane spends its 16 cycles
without a key on operations, on the engine's own time or on beats. Once one
lane has performed every operation, the other has at most 128 left. The
record of such a batch is pushed no later than cycle
``max(c, a + 272 (floor((33m + 58s + 3v) / 8) + 18)) + 100``.

For example, one insert at the default ``KICK_BOUND`` of 10 that walks ten
steps with halves in every frontier (``m = 1``, ``s = 10``, ``v = 20``) needs
``33 + 580 + 60 + 16 = 689`` cycles without a key in each lane. Of these, 471
are the engine's own time and the message's beats, which can pass unused in
one lane's short gaps while the other lane is in a burst, and 202 are the
lane's copies of 81 quad reads and 20 writes. With only 16 idle cycles after
each burst of 256 keys, that takes 44 periods of 272 cycles, so the record is
pushed by ``a + 11,968 + 100 = a + 12,068``, which is 28.4 µs at 425 MHz. With
the average gaps of the offered load, about 110 idle cycles after a 256-key
burst, the same 689 cycles come within seven bursts, about 2,600 cycles. Two
such inserts in one batch do not fit in the queue, and their bound is
``a + 272 (168 + 18) + 100 = a + 50,692``, or 119 µs.

A quad read whose first copy is uncorrectable waits for the other lane's copy
(see below), which under a burst in that lane comes only after the burst and
that lane's backlog, and the bounds assume no such read, as the first one
does.

When the first answer of a quad read has an uncorrectable error in any
table, the engine waits for the other lane's answer of the same read and
takes each table from the copy that is clean. A table is treated as
uncorrectable only when both lanes' copies of its slot are. For example, let
key ``K`` be single width in slot 5 of table 1, with a double-bit error in
lane 0's copy of that slot. An insert or a delete of ``K`` whose home read is
answered first by lane 0 waits for lane 1's answer and finds ``K`` there, as
it would with no error. A slot damaged in one lane is thus treated by its
clean contents. A move, a clear or a repair of it writes both lanes' copies
with fresh check bits, which heals the damaged one, and a repair of it keeps
its entry as for a clean slot. Such a read waits for the slower lane, so a damaged copy can
make an insert wait for the end of a key burst in the other lane.

The reads of a walk step are issued back to back, so while the engine waits
for the second copy of one of them, the faster lane can answer the later reads
of the step. Those answers wait in read order behind the one that waits, and
each is passed on in its turn, at once when it is clean in every table and
otherwise when the other lane's copy has come. So every table of every answer,
home reads and walk reads alike, comes from a clean copy when either lane has
one.

Bit 29 of the completion record is set when an exact-match message of the
batch met a slot whose copies are uncorrectable in both lanes. A slot damaged
in one lane alone leaves bit 29 clear. Both lanes count and log the errors
that their own copies of a quad read find, including a copy whose answer was
dropped, so such damage is seen in the error counters and in ``ECC_LOG``, and
software can heal the slot with a repair message. The repair keeps a
readable entry, so it is safe to send even when later inserts have moved
keys into or out of the logged slot.

When a batch is aborted, none of its exact-match changes take effect. Moves
already made stay, and the old copies they left behind are cleared by
ordinary writes after the aborted commit, so every key keeps exactly one
placement. The completion record of an aborted batch still carries the
counts of the messages that were performed.

Counts and statistics
^^^^^^^^^^^^^^^^^^^^^

The completion record counts, saturating at 255, the inserts that succeeded
(new or rewritten, in the tables or the stash), the inserts that failed, and
the deletes that found their key. The unsupported count is always zero.
The statistics pulse ``em_insert_ok``, ``em_insert_fail`` or ``em_delete``
once per message when the engine decides it, and ``stash_used`` is the number
of stash entries that are valid in either lane or reserved.

What software may rely on
^^^^^^^^^^^^^^^^^^^^^^^^^

From the epoch of a batch's commit, each lane finds exactly the keys the batch
left present, with their last results, and before it exactly the keys of the
previous state. A key that the batch does not touch hits with the same result
throughout, also while entries move. Where a key was placed is not part of the
interface: indirect reads of tables 14 and 15 show it, and it can change with
every later insert.

Tables
~~~~~~

Each table is written to both lane copies. Depths marked scaled shrink to
``max(full >> TABLE_SHIFT, 16)`` words, where ``TABLE_SHIFT`` is a parameter
of ``ar_top`` (0 for the full-size design). A search column's depth is four
banks of its per-bank rows, each scaled the same way.

.. list-table:: Tables
   :header-rows: 1
   :widths: 6 16 18 8 8 44

   * - Id
     - Table
     - Words (full size)
     - Bits
     - Stage
     - Notes
   * - 0
     - VRF binding
     - 4,096
     - 5
     - 0
     - ``{valid, profile[3:0]}`` per VRF
   * - 1
     - Port binding
     - 256
     - 5
     - 0
     - ``{valid, profile[3:0]}`` per ingress port
   * - 2
     - Profile
     - 64
     - 512
     - 2
     - Address ``{profile[3:0], word[1:0]}``, words 0 to 2. Word 3 is out of
       range.
   * - 3
     - IPv4 root
     - 4,096
     - 512
     - 0
     - Root node of each VRF's IPv4 tree
   * - 4
     - IPv6 root
     - 4,096
     - 512
     - 0
     - Root node of each VRF's IPv6 tree
   * - 5 to 12
     - Search column 1 to 8
     - 4 x 512, 512, 1K, 1K, 2K, 4K, 16K, 16K (scaled)
     - 512
     - 5, 8, 11, 14, 17, 20, 23, 26
     - Address ``{bank[1:0], row}``
   * - 13
     - Carve map
     - 8
     - 8
     - as column
     - Word ``c`` is column ``c + 1``. Bits ``2b+1:2b`` name the owner of
       bank ``b``: 0 destination LPM, 1 ACL, 2 RPF, 3 none. Word ``c`` is
       read at column ``c + 1``'s stage.
   * - 14
     - Exact match
     - 4 x 16,384 (scaled)
     - 199
     - 5
     - Address ``{table[1:0], index[13:0]}``. Written on the operation path
       only, a write, burst or fill on the update stream is malformed.
   * - 15
     - Stash valid bits
     - 64
     - 1
     - 7
     - This lane's valid bit of each stash entry, in data bit 0. Operation
       path only, like table 14.
   * - 16
     - ACL rule-set roots
     - 16
     - 512
     - 3
     - Root instruction word of each rule set
   * - 17
     - ACL rules
     - 8,192 (scaled)
     - 371
     - 29
     - One rule per word, held in four read copies
   * - 18
     - ACL hit counters
     - 8,192 (scaled)
     - 48
     - 
     - One counter per rule and lane. Indirect read only, a write, burst or
       fill is malformed.
   * - 19
     - Result configuration
     - 1
     - 29
     - 34
     - Default unit
   * - 20
     - Path list
     - 65,536 (scaled)
     - 15
     - 35
     - ``{valid, group[13:0]}``
   * - 21
     - ECMP group
     - 16,384 (scaled)
     - 18
     - 38
     - ``{valid, base_row[13:0], rows_log2[2:0]}``
   * - 22
     - Member rows
     - 16,384 (scaled)
     - 160
     - 41
     - Four 40-bit slots, slot ``s`` in bits ``[40s+39 : 40s]`` (see
       below). Kept in two read copies, both written by every write.
   * - 23
     - Protected pairs
     - 16,384 (scaled)
     - 28
     - 45
     - ``{primary_adj[13:0], backup_adj[13:0]}``, primary in bits 27:14
   * - 24
     - Adjacency
     - 16,384 (scaled)
     - 64
     - 48
     - Opaque adjacency word
   * - 25
     - Fast-reroute configuration
     - 1
     - 2
     - 44
     - Both-down policy (0 drop, 1 punt, 2 keep the hashed primary)
   * - 26
     - Exact-match class limits
     - 4
     - 18
     - 
     - Held by the insert engine, not by the lanes (see Exact-match updates)
   * - 27
     - RPF IPv4 root
     - 4,096
     - 512
     - 0
     - Root node of each VRF's IPv4 RPF tree
   * - 28
     - RPF IPv6 root
     - 4,096
     - 512
     - 0
     - Root node of each VRF's IPv6 RPF tree
   * - 29
     - RPF map
     - 65,536 (scaled)
     - 14
     - 30
     - One entry per path list: ``{valid, default, set[11:0]}``, valid in bit
       13
   * - 30
     - RPF sets
     - 4,096 (scaled)
     - 256
     - 33
     - Ingress port mask, bit ``p`` for port ``p``

The stage is the cycle after a key enters the lookup pipeline in which that
table is read, and a commit's in-place write to the table lands in the same
position of the pipeline. A word's ``beats_m1 + 1`` must not exceed
``ceil(bits / 64)``, and bits above the word width are ignored.

.. list-table:: Member slot (40 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - ``backup_bit``, liveness bit of the backup adjacency
   * - 12
     - ``backup_valid``
   * - 24:13
     - ``primary_bit``, liveness bit of the primary adjacency
   * - 38:25
     - ``pair``, protected pair index
   * - 39
     - ``valid``

Result configuration word (table 19), from bit 0: ``mode[1:0]``,
``queue_base[3:0]``, ``queue_log2[2:0]``, two spare bits, then the 18-bit
default action.

Profile words (table 2), fields from bit 0:

.. list-table:: Profile word 0
   :header-rows: 1

   * - Bits
     - Field
   * - 221:0
     - ``em_sel[36:0]``, 6 bits each, ``em_sel[j]`` at bits ``6j+5:6j``
   * - 443:222
     - ``acl_sel[36:0]``, the same way
   * - 444
     - ``lpm_en``
   * - 445
     - ``lpm_v6``
   * - 451:446
     - ``lpm_offset``
   * - 452
     - ``em_en``
   * - 453
     - ``em_double``
   * - 455:454
     - ``em_class``
   * - 456
     - ``acl_en``
   * - 460:457
     - ``acl_set``
   * - 466:461
     - ``precedence[2:0]``, 2 bits each, ``precedence[0]`` at bits 462:461
   * - 472:467
     - ``rpf_offset``
   * - 474:473
     - ``rpf_mode``: 0 off, 1 loose, 2 strict, 3 as off
   * - 475
     - ``rpf_allow_default``
   * - 477:476
     - ``rpf_action``: 0 drop, 1 punt, 2 mark, 3 as drop
   * - 481:478
     - ``rpf_queue``

Profile word 1 holds ``em_mask`` in bits 295:0, ``ecmp_bytes`` in bits
335:296 and ``cpu_bytes`` in bits 375:336. Profile word 2 holds ``acl_mask``
in bits 295:0.

Search tables
~~~~~~~~~~~~~

This part is needed only to build node images. Each VRF and family has a
range tree. Its root is the VRF's word in the root table, and its other nodes
sit in the search columns. RPF trees have the same format, with their roots in
tables 27 and 28. A node word is 512 bits:

.. list-table:: Node word
   :header-rows: 1

   * - Bits
     - Field
   * - 1:0
     - Kind: 0 empty, 1 internal, 2 leaf
   * - 4:2
     - ``count``, the number of boundaries used
   * - 7:5
     - ``skip``, columns passed over before the children
   * - 23:8
     - ``base``, column address of the child block
   * - 255:32
     - IPv4: seven 32-bit boundaries, boundary ``j`` at ``32j+63:32j+32``
   * - 399:256
     - IPv4 leaf: eight 18-bit interval results, result ``i`` at
       ``18i+273:18i+256``
   * - 415:32
     - IPv6: three 128-bit boundaries, boundary ``j`` at ``128j+159:128j+32``
   * - 487:416
     - IPv6 leaf: four 18-bit interval results from bit 416

A node compares the address with its first ``count`` boundaries (at most 3 for
IPv6), and the interval index ``i`` is the number of those boundaries that are
less than or equal to the address. A leaf answers with result ``i``. An
internal node continues at column address ``base | i`` in the column ``1 +
skip`` after its own (the root is column 0). An empty node, a bank that the
carve map does not give to the tree's owner (which reads as an empty node), an internal node whose next column is past
column 8, and a disabled LPM all answer miss. A node of kind 3 answers miss as
an empty node does, and an IPv6 node compares at most its first three
boundaries, also when ``count`` is larger. A column address selects bank
``addr[R+1:R]`` and row ``addr[R-1:0]``, where ``R`` is the log2 of the
column's rows per bank, and higher address bits are ignored.

Each bank of a column has one owner in the carve map. The destination walk
reads only banks owned by the destination LPM (0), the ACL program only banks
owned by the ACL (1) and the RPF walk only banks owned by RPF (2), so the
three walks of one key never read the same bank. A bank owned by none (3) is
read by no walk. A carve word is written at its column's stage like a node, so
a carve change made by a commit takes effect at the commit's epoch. Software
must give a bank to another owner only when no node of the old owner that is
reachable at that epoch lies in it, and must fill it for the new owner before
any node reachable by the new owner points into it. Node images can then be
moved between owners while keys run. Likewise an
index into the path list, groups, member rows, pairs or adjacencies uses only
as many low bits as the table's depth needs.

Batches and commits
~~~~~~~~~~~~~~~~~~~

A batch is every message after the previous commit, up to and including the
next commit. Writes, bursts and fills outside a commit are shadow writes: they
are performed in both lanes at some time after their message is accepted and
before the batch's commit takes effect in that lane. Software must direct
them only at words that no key of an epoch still in flight can read, that is
words unreachable in the current epoch and not freed by a commit whose
completion record has not yet been read. The time at which a shadow write
lands is otherwise unspecified.

A commit's in-place writes take effect atomically in each lane: every key
stamped with the commit's epoch or later reads all of them, and every earlier
key reads none. Two in-place writes to the same word in one commit are both
performed, in message order, so the later one wins. Writes to one word in
shadow are performed in message order.

Every commit message advances each lane's epoch by one, including a commit of
zero writes and an aborted one, so the epoch of a lane equals the number of
commit messages it has applied since reset. The commit with ``n`` writes
delays the keys behind it by at most ``max(n, 1)`` cycles, never past a key's
72-cycle release.

When the commit has taken effect in both lanes and no key of an older epoch
can still read a table, the block pushes a completion record into the
completion FIFO and sets the completion interrupt status bit. The FIFO holds
16 records. While 16 commits are in flight or waiting in the completion FIFO,
the update stream is not accepted after the next commit header. Records leave in commit order.

.. list-table:: Completion record (64 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - Epoch that the commit started, which is the lane epoch after it (1 for
       the first commit after reset)
   * - 19:16
     - Malformed messages in the batch, saturating at 15
   * - 23:20
     - Status: 0 applied, 1 aborted
   * - 28:24
     - In-place writes applied
   * - 29
     - An exact-match message of the batch met a slot with an uncorrectable
       error
   * - 30
     - A repair of the batch cleared its slot alone although the slot read
       uncorrectable or held a double-width half (see Repairs)
   * - 31
     - Zero
   * - 39:32
     - Inserts that succeeded
   * - 47:40
     - Inserts that failed
   * - 55:48
     - Deletes performed
   * - 63:56
     - Zero (formerly unsupported exact-match messages)

Malformed messages
~~~~~~~~~~~~~~~~~~

A message is malformed when its kind is unknown, its table is unknown or
reserved for its kind, a word address lies outside the table
(``addr + count + 1`` above the depth, or a profile word 3), ``beats_m1`` is
too large for the table or wrong for its kind, ``count`` is not 0 in a write,
a commit announces more than 16 writes or holds a part that is not a valid
write message, ``upd_tlast`` arrives before the message's last beat, or the
last beat lacks ``upd_tlast``. The block then discards beats up to and
including the next beat with ``upd_tlast``, counts the message, logs its
header and error code, and sets the update error interrupt status bit. The
batch is aborted: its commit performs none of its in-place writes and reports
status aborted. A malformed commit (codes 7 and 8, or a length or
``upd_tlast`` error inside it) still ends its batch, advances the epoch and
gives an aborted record, and the logged header is the commit's header. When a
header has several faults the lowest code is reported, and the range rule uses
``count`` for a write too. A part whose header has any fault of its own is
reported with code 8. A commit header that arrives while the block
discards up to ``upd_tlast`` is discarded with the rest and is not a commit.
A repair's ``addr`` is not range-checked, because only its low bits are used.
The ``addr`` and ``count`` of inserts and deletes, and a repair's ``count``,
are ignored and not range-checked.
Words of an aborted
batch that were written in shadow,
including those of a burst cut short, have undefined contents.

.. list-table:: Update error codes
   :header-rows: 1

   * - Code
     - Error
   * - 1
     - Unknown kind
   * - 2
     - Unknown or reserved table
   * - 3
     - Address out of range
   * - 4
     - Bad length or count
   * - 5
     - ``upd_tlast`` before the last beat
   * - 6
     - Last beat without ``upd_tlast``
   * - 7
     - Commit with more than 16 writes
   * - 8
     - Commit part that is not a valid write

Table memory and scrubbing
--------------------------

Each lane's table memory holds that lane's copy of every table above and
serves three kinds of access: key reads by the lookup units at fixed stages,
operations from the update engine (writes, fills, indirect reads and the
exact-match operations below), and scrub reads. Key reads always win.
Operations on one table are performed in the order the lane took them, and
a read sees every earlier write of the same lane. Every read port presents
its address in cycle ``S`` and sees the corrected word with its ``sbe`` and
``dbe`` flags in cycle ``S + 2``.

.. list-table:: Read ports added for the exact-match engine, the ACL, the selector and the reverse-path check
   :header-rows: 1
   :widths: 22 12 66

   * - Port
     - Stage
     - Word
   * - ``em_rd[t]``, t = 0 to 3
     - 5
     - Entry ``em_entry_t`` of exact-match table ``t``
   * - ``acl_rule_rd[c]``, c = 0 to 3
     - 29
     - Rule from copy ``c`` of table 17
   * - ``member_rd[c]``, c = 0 to ``MEMBER_COPIES - 1``
     - 41
     - Member row from copy ``c`` of table 22
   * - ``cfg.acl_root[s]``
     - 3
     - Root word of rule set ``s``, a register
   * - ``rpf_root4_rd``, ``rpf_root6_rd``
     - 0
     - RPF root words of the key's VRF (tables 27 and 28)
   * - ``rpf_col_rd[c]``, c = 0 to 7
     - as column ``c + 1``
     - RPF node of column ``c + 1``, an empty node from a bank not owned by
       RPF
   * - ``rpf_map_rd``
     - 30
     - RPF map entry (table 29)
   * - ``rpf_set_rd``
     - 33
     - RPF set (table 30)

Tables kept in copies (rules, member rows, protected pairs) get every write
in every copy, and an indirect read returns copy 0.

Exact-match operations
~~~~~~~~~~~~~~~~~~~~~~

An ``OP_WRITE`` of table 14 writes the entry in ``data[198:0]`` to table
``addr[15:14]`` at index ``addr[13:0]``, ordinary or in a wave at stage 5. An
indirect read of table 14 returns the entry at the same address.

An ``OP_EMQUAD`` of table 14 reads the slot ``data[16t+15:16t]`` of every
table ``t`` (only the low index bits are used). The insert engine queues each
quad read in both lanes, and each lane answers it on its own ``emq``. The
four reads are made in
one cycle in which no key reads an exact-match table, after every earlier
operation on those tables and before any later one. The result comes back on
``emq`` as a one-cycle ``valid`` with the four corrected entries and the four
``dbe`` flags, one result per quad read and in the order of the quad reads.
A quad read with an uncorrectable error in table ``t`` sets ``dbe[t]``, and
``entry[t]`` is then undefined. Errors found by a quad read are counted and
logged like those of any other read, with table 14 and the address
``{t, index}``.

An ``OP_WRITE`` of table 15 sets this lane's valid bit ``addr[5:0]`` of the
stash to ``data[0]``. It is performed in one cycle, and ``stash_op`` shows
``en``, ``index`` and ``valid`` in exactly that cycle. An ordinary write is
performed in a cycle in which the slot at stage 7 is not a key. A wave write
is performed in its own slot's cycle at stage 7, that is cycle ``t + k + 7``
for slot ``k`` of a wave whose first slot is issued in cycle ``t``. The table
memory keeps its own copy of the 64 bits, which starts at zero after reset, for
indirect reads of table 15.

ACL tables
~~~~~~~~~~

The 16 rule-set roots are registers like the profiles. They are written at
stage 3 and read by the ACL in the same cycle as combinational outputs, so an
ordinary write waits for a cycle in which the slot at stage 3 is not a key.

An indirect read of table 18 (``addr`` = rule, bit 24 of ``IND_CTRL`` set
for a read-and-clear, carried as ``data[0]`` on the operation path) is
passed to the lane's counters once, in order with the lane's other reads.
``count.req`` is high for one cycle with ``count.rule = addr[12:0]`` and
``count.clear = data[0]``. The counter answers with ``count.ret`` high for one
cycle, the value in ``count.count`` and the error flags in ``count.sbe`` and
``count.dbe``, at any later time. The table memory returns that value in
``data[47:0]`` of the read data with zero elsewhere, and the flags as the
read's own error flags, reported like those of any indirect read. The lane makes one indirect read at a time, so
exactly one counter request is open at once.

Error reports
~~~~~~~~~~~~~

Every read with check bits that finds an error is counted, however many are
found in one cycle. Each lane reports per cycle on ``ecc_*`` the number of its
reads that found a corrected error (``ecc_sbe``) and the number that found an
uncorrectable one (``ecc_dbe``), both 0 to 51, together with the table and
address of one of them. That one is the first uncorrectable error in the
order below, or the first corrected error when none is uncorrectable:

#. VRF binding, IPv4 root, IPv6 root, RPF IPv4 root, RPF IPv6 root
#. Search columns 1 to 8, in each column the LPM read, then the ACL read, then
   the RPF read
#. Exact-match tables 0 to 3, ACL rule copies 0 to 3
#. Path list, ECMP group, member copies, pair copies, adjacency, RPF map, RPF
   set
#. Indirect read, quad read (tables 0 to 3), scrub read

A word read by two ports in one cycle counts once per read. For example, a
key whose reads of column 3 and of rule copy 1 are both uncorrectable, in a
cycle in which a quad read finds a corrected error in table 2, gives
``ecc_dbe`` = 2 and ``ecc_sbe`` = 1 and names the column 3 word. The
reported address is the address an indirect read would use: ``{bank, row}``
for a search column (whichever port read it), ``{table, index}`` for table 14, and the index alone for
a table kept in copies.

Scrubbing
~~~~~~~~~

The scrubber of a lane reads every word of every table with check bits, one
word at a time, and repairs corrected words. It walks the RAMs in this order,
each from word 0 up: VRF binding, IPv4 root, IPv6 root, search columns 1 to
8 (banks 0 to 3 of each, whatever their owner), path list, ECMP group, member
copies, pair copies, adjacency, exact-match tables 0 to 3, rule copies 0 to 3,
RPF IPv4 root, RPF IPv6 root, RPF map, RPF sets. After the last word
of the last RAM, ``scrub_pass`` is high for one cycle and the walk starts
again from the first. Configuration registers are not scrubbed.

A scrub read becomes due ``SCRUB_INTERVAL`` cycles after the previous one was
made (or after reset), and not before the previous word is finished, that is
checked and, when it needs one, its write-back taken or cancelled. A word is
checked four cycles after its read, so reads are at least five cycles apart
whatever the interval. The read
is made in the first cycle from then on in which its RAM has no key read, no
operation waiting or in progress, and no wave write waiting, so it never
delays a key, an operation or a wave. The four exact-match tables count as
one RAM here, as they do for quad reads. While ``SCRUB_INTERVAL`` is 0 no
scrub read is made, and the walk resumes where it stopped when the interval
is set again. The register is 256 after reset, so a lane scrubs one word
every 256 cycles unless software changes it.

A scrub read that finds a corrected error is counted and logged as a
corrected error, and the corrected word is written back with fresh check
bits through the RAM's operation register. From the cycle after the word is
checked until the write-back is taken, no operation for that RAM is moved into
its register and no wave begins, so these wait behind it. The write-back is
taken once the register is empty and the wave buffer holds no write. It is
cancelled when an operation or a wave write has written that word between
the scrub read and the cycle it would be taken, because the word then holds
newer data with fresh check bits. A write-back can therefore never overwrite
a newer write, and every word read with a corrected error is either written
back or overwritten before the walk moves on. Writes to other words of the
RAM only make the write-back wait. A scrub read that finds an uncorrectable
error is counted and logged as one and never written back, so the word keeps
failing every key that reads it until software rewrites it.

Liveness
--------

A liveness event sets bit ``live_index`` of the 4,096-bit liveness map to
``live_state`` (1 is up). ``live_ready`` is high whenever the block has
finished initialisation, so one event per cycle is accepted. The map is zero
(every bit down) after reset and is not ordered by epoch. Both lanes read the
same map.

Each key reads the liveness bits of all its candidates at once. It sees the
map as left by every event accepted up to one cycle ``c`` and by none after
it, where ``a + 42 <= c <= a + 58`` for a key accepted in cycle ``a``. So,
with the event accepted in cycle ``e``, every key accepted in cycle ``e - 42``
or later sees the new state, every key accepted in cycle ``e - 59`` or earlier
sees the old state, and a key in between may see either. Within a lane, ``c``
never decreases from one key to the next. In particular every
key accepted 8 or more cycles after a link's bit clears sees it down, however
many prefixes depend on that link, and moves to the backup or to another
member.

The liveness bits belong to the member slot, not to the pair. Software that
changes which link a pair's primary or backup uses must rewrite every slot
that names the pair in the same commit, or use a new pair.

Failover log
~~~~~~~~~~~~

The failover log tells the CPU which links changed state and when. An
accepted event whose ``live_state`` differs from the bit's state, as left by
every event accepted before it, adds an entry at the tail of a 64-entry FIFO.
An event that does not change its bit adds nothing.

.. list-table:: Failover log entry (45 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 11:0
     - ``index``
     - Liveness bit
   * - 12
     - ``state``
     - New state (1 is up)
   * - 44:13
     - ``stamp``
     - Cycle in which the event was accepted

The stamp is a 32-bit cycle count that is zero in the second cycle after the
last clock edge at which ``rst_n`` is sampled low, and wraps. An entry for an
event accepted in cycle ``e`` is added in cycle ``e + 1``, so ``count``
includes it from cycle ``e + 2``, when it is also at the head if the log was
empty.

.. list-table:: Log signals to the register block (``ar_fo_if``)
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``valid``
     - out
     - The log holds an entry
   * - ``entry``
     - out
     - The oldest entry, valid with ``valid``
   * - ``count``
     - out
     - Entries held, 0 to 64
   * - ``overflow``
     - out
     - Entries lost to a full log, saturating at 65,535
   * - ``pop``
     - in
     - Remove the oldest entry (ignored while ``valid`` is low)
   * - ``clear``
     - in
     - Empty the log and zero ``overflow``
   * - ``live_word_index``
     - in
     - Selects map bits ``32w+31:32w``
   * - ``live_word``
     - out
     - Those map bits, combinationally in the same cycle

An entry that is due while the log holds 64 entries is lost and
``overflow`` counts it, even when a pop happens in the same cycle. An entry
due in the cycle of a clear is lost without being counted. A clear takes
precedence over a pop. Reset empties the log and zeroes ``overflow`` and the
stamp.

The map word seen in cycle ``t`` holds every event accepted up to cycle
``t - 2``. Every event accepted before a clear is in the map from the cycle
after the clear, and every change accepted in or after the cycle of the clear
is logged until the log fills. After an overflow or a reset, software
therefore clears the log, reads the 128 map words, and then applies the log
entries in order to keep its copy of the map.

Reset and initialisation
------------------------

The block samples ``rst_n`` into a register before it reaches the units, so
every unit is in reset over the cycles that follow the clock edges at which
``rst_n`` is sampled low, and one cycle low is enough. From the first such
edge on, ``key_ready``, ``upd_tready``, ``live_ready``, ``res_valid``, the
five AXI4-Lite ready and valid outputs and ``irq`` are low, so no transfer
is made while the units are in reset. At the next edge every control
register returns to its reset value, every key and result in flight is
dropped, and the epochs, counters, logs, round-robin counts and liveness map
are cleared. Because the reset is synchronous, outputs are undefined before
the first edge that samples ``rst_n`` low, and a transfer made in a cycle in
which ``rst_n`` is low but not yet sampled completes at the port and is then
dropped by the reset.

The units leave reset one cycle after ``rst_n`` rises. The block then writes
every word of every table to zero, which ends at most ``2^D + 17`` cycles
after ``rst_n`` rises, where ``D`` is the log2 of the deepest table at the
configured ``TABLE_SHIFT``. ``key_ready``, ``upd_tready``, ``live_ready`` and
``res_valid`` stay low until the status register's init-done bit is set. A
transfer can be accepted in the first cycle in which init done is set, and
``key_ready``, ``upd_tready`` and ``live_ready`` are first high in that same
cycle. ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are first
high in the third cycle after reset (the first cycle after reset being the
first with ``rst_n`` high), also during initialisation, so a request offered
in the first cycle after reset is taken in the third.

A zero table word is harmless: a zero node is empty, a zero binding is
invalid, a zero profile disables every source and the reverse-path check (so
every key goes to the default unit with verdict not checked), a zero carve word
gives every bank of its column to the destination LPM, a zero RPF map entry is
invalid, and a zero result configuration spreads by hash over queue 0.

A reset in mid-traffic drops every key in flight, RPF walks and verdicts
included, and clears the RPF tables with the others. After initialisation
every key is looked up against the cleared tables until software writes them
again, so the check stays off until a profile that turns it on is written.

Registers
---------

The AXI4-Lite registers are 32 bits wide. Reads of unlisted addresses return
zero and writes to them are ignored. Both answer ``OKAY``. Nothing written
here changes a lookup result. The C header ``sw/ar_regs.h`` carries the same
map.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x41524642
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010100
   * - 0x008
     - ``CTRL``
     - WO
     - Bit 0: write 1 to copy every counter into its snapshot. Bit 1: write
       1 to clear every counter.
   * - 0x00C
     - ``STATUS``
     - RO
     - Bit 0 init done, bit 1 completion record waiting, bit 2 indirect read
       busy, bit 3 failover log entry waiting
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - Interrupt bits, see below
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - Same bits, zero after reset
   * - 0x020
     - ``COMP_COUNT``
     - RO
     - Records in the completion FIFO
   * - 0x024
     - ``COMP_LO``
     - RO
     - Bits 31:0 of the oldest record, zero when empty. A record can be zero
       as well, so ``COMP_COUNT`` or ``STATUS`` bit 1 tells whether one is
       waiting.
   * - 0x028
     - ``COMP_HI``
     - RO
     - Bits 63:32 of the oldest record. Reading it removes the record.
   * - 0x030
     - ``UPD_ERR_COUNT``
     - RO
     - Malformed messages, saturating
   * - 0x034
     - ``UPD_ERR_CODE``
     - RO
     - Error code of the last malformed message
   * - 0x038
     - ``UPD_ERR_HDR_LO``
     - RO
     - Bits 31:0 of its header beat
   * - 0x03C
     - ``UPD_ERR_HDR_HI``
     - RO
     - Bits 63:32 of its header beat
   * - 0x040
     - ``ECC_SBE_COUNT``
     - RO
     - Corrected table errors of both lanes, saturating
   * - 0x044
     - ``ECC_DBE_COUNT``
     - RO
     - Uncorrectable table errors of both lanes, saturating
   * - 0x048
     - ``ECC_LOG``
     - RW
     - First uncorrectable error since cleared: bit 31 valid, bit 30 lane,
       bits 29:25 table, bits 19:0 word address. Writing 1 to bit 31 clears
       it and ``ECC_LOST``.
   * - 0x04C
     - ``ECC_LOST``
     - RO
     - Uncorrectable errors not logged in ``ECC_LOG`` since its last clear,
       bits 15:0, saturating
   * - 0x050
     - ``KICK_BOUND``
     - RW
     - Exact-match kick-out bound in bits 7:0, 10 after reset
   * - 0x054
     - ``SCRUB_INTERVAL``
     - RW
     - Cycles between scrub reads in bits 15:0, 0 stops the scrubber, 256
       after reset
   * - 0x058
     - ``STASH_USED``
     - RO
     - Stash entries valid in either lane or reserved by the insert engine,
       bits 6:0
   * - 0x060
     - ``IND_CTRL``
     - RW
     - Indirect read request, see below
   * - 0x064
     - ``IND_STATUS``
     - RO
     - Bit 0 data valid, low from a request until its word returns. Bit 1
       corrected error, bit 2 uncorrectable error.
   * - 0x080 to 0x0BC
     - ``IND_DATA0`` to ``IND_DATA15``
     - RO
     - The word read, bits ``32i+31:32i`` in ``IND_DATAi``
   * - 0x0C0
     - ``FO_COUNT``
     - RO
     - Entries in the failover log, 0 to 64
   * - 0x0C4
     - ``FO_OVERFLOW``
     - RW
     - Entries lost to a full log in bits 15:0, saturating. Writing 1 to
       bit 31 empties the log and zeroes the count.
   * - 0x0C8
     - ``FO_LO``
     - RO
     - Oldest log entry: bit 31 valid, bit 12 new state, bits 11:0 liveness
       index. Zero when empty.
   * - 0x0CC
     - ``FO_HI``
     - RO
     - Stamp of the oldest entry, zero when empty. Reading it removes the
       entry.
   * - 0x100 + 0x40 l
     - Lane ``l`` counters A
     - RO
     - Counter snapshots, see below
   * - 0x200 + 0x80 l
     - Lane ``l`` counters B
     - RO
     - Counter snapshots, see below
   * - 0x300
     - Shared counters
     - RO
     - Counter snapshots, see below
   * - 0x400 + 4w
     - ``LIVE_WORD0`` to ``LIVE_WORD127``
     - RO
     - Liveness map bits ``32w+31:32w``

Byte strobes are honoured, so a byte whose ``wstrb`` bit is 0 is not
written, and a command bit (``CTRL``, bit 31 of ``ECC_LOG``, ``FO_OVERFLOW``
and ``IND_CTRL``) acts only when its byte is written. ``CTRL`` bit 1 also
clears ``UPD_ERR_COUNT``, ``ECC_SBE_COUNT`` and ``ECC_DBE_COUNT``. It does not
touch the failover log.

Interrupts
~~~~~~~~~~

A bit of ``IRQ_STATUS`` is set by its event and stays set until software
writes 1 to it. An event in the cycle of that write sets the bit again, so
none is lost. ``irq`` is high while any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``, and follows a change of either within two cycles.

.. list-table:: Interrupt bits
   :header-rows: 1
   :widths: 8 24 68

   * - Bit
     - Name
     - Set by
   * - 0
     - Completion
     - A record added to the completion FIFO
   * - 1
     - Update error
     - A malformed update message
   * - 2
     - Uncorrectable table error
     - An uncorrectable error reported by either lane, including one found
       by the scrubber
   * - 3
     - Corrected table error
     - A corrected error reported by either lane
   * - 4
     - Failover log not empty
     - Every cycle in which the log holds an entry, so a clear does not hold
       until the log has been read out
   * - 5
     - Failover log overflow
     - An increase of the lost-entry count
   * - 6
     - Insert failed
     - An exact-match insert that the insert engine gives up on

Counters
~~~~~~~~

Every counter is 48 bits wide, zero after reset, and wraps to zero after
2^48 - 1 (7.6 days at one event per cycle). Software reads counters only
through their snapshots. Writing 1 to ``CTRL`` bit 0 copies every counter into
its snapshot at once, and the snapshot then holds still until the next such
write, so the two words of a counter and counters of different lanes always
belong together. Each snapshot is a low word (bits 31:0) at the listed offset
and a high word (bits 47:32 in bits 15:0) at offset + 4.

A ``CTRL`` write takes effect in cycle ``w``, two cycles before the cycle in
which ``bvalid`` rises for it. The snapshot holds every event of the cycles before ``w``. A
clear drops every event of the cycles before ``w``, and events of cycle ``w``
and later are counted after it. With bits 0 and 1 written together the
snapshot takes the values before the clear.

.. list-table:: Lane counters A, at 0x100 + 0x40 l
   :header-rows: 1
   :widths: 10 90

   * - Offset
     - Counts
   * - +0x00
     - Keys accepted
   * - +0x08
     - Results taken (``res_valid`` and ``res_ready``)
   * - +0x10
     - Wave slots: ``max(n, 1)`` per commit, ``n`` being the in-place writes
       applied, so an aborted commit counts one
   * - +0x18
     - Default-unit answers: results taken with source 0 that are not error
       punts
   * - +0x20
     - Error punts: results taken with status 3

.. list-table:: Lane counters B, at 0x200 + 0x80 l
   :header-rows: 1
   :widths: 10 90

   * - Offset
     - Counts
   * - +0x00
     - Results taken with status CPU and reason receive (3)
   * - +0x08
     - Results taken with status CPU and reason ACL CPU (5)
   * - +0x10
     - Results taken with status CPU and reason both down (9)
   * - +0x18
     - Results taken with status CPU and reason default unit (1)
   * - +0x20
     - Results taken with status CPU and any other reason
   * - +0x28
     - Corrected table errors reported by the lane
   * - +0x30
     - Uncorrectable table errors reported by the lane
   * - +0x38
     - Exact-match hits: keys whose exact-match lookup hit, in a table or in
       the stash
   * - +0x40
     - Stash hits: keys that hit in the stash
   * - +0x48
     - ACL hits: keys whose ACL lookup matched a rule, whatever its action
   * - +0x50
     - Failovers: forward results whose selector used a backup or a member
       other than the hashed one
   * - +0x58
     - Scrub passes completed over every RAM of the lane
   * - +0x60
     - RPF checked: keys whose reverse-path check was on (verdict passed,
       failed or error)
   * - +0x68
     - RPF failed: keys whose verdict was failed

The five CPU counters of a lane add up to its results taken with status CPU.
The table error counters count the same reports as ``ECC_SBE_COUNT`` and
``ECC_DBE_COUNT``, one lane each.

.. list-table:: Shared counters, at 0x300
   :header-rows: 1
   :widths: 10 90

   * - Offset
     - Counts
   * - +0x00
     - Exact-match inserts that succeeded
   * - +0x08
     - Exact-match inserts that failed
   * - +0x10
     - Exact-match deletes

Table errors
~~~~~~~~~~~~

``ECC_SBE_COUNT`` and ``ECC_DBE_COUNT`` add the ``ecc_sbe`` and ``ecc_dbe``
numbers of both lanes in every cycle and hold at 2^32 - 1. The lane counters
at +0x28 and +0x30 of block B add the same numbers of their own lane, so the
corrected counters of the two lanes add up to ``ECC_SBE_COUNT`` until it
saturates or either is cleared.

``ECC_LOG`` holds one uncorrectable error, the first since it was cleared. In
a cycle with several, lane 0 goes before lane 1, and within a lane the error
named on ``ecc_*`` is logged (the first in the order under Table memory and
scrubbing). Every other uncorrectable error found while the log is valid, or
in the cycle it is filled, adds one to ``ECC_LOST``. Writing 1 to bit 31 of
``ECC_LOG`` empties the log and zeroes ``ECC_LOST``, and errors of that cycle
are logged and counted after the clear. For example, with the log empty, a
cycle in which lane 0 finds two uncorrectable errors and lane 1 one logs the
first of lane 0 and sets ``ECC_LOST`` to 2. ``CTRL`` bit 1 does not touch
``ECC_LOG`` or ``ECC_LOST``.

A table word is protected in segments of at most 64 data bits. A read is
uncorrectable when any segment is, and corrected when no segment is
uncorrectable and at least one was corrected.

Indirect reads
~~~~~~~~~~~~~~

.. list-table:: ``IND_CTRL`` fields
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 31
     - start / busy
     - Write 1 to send the request. Reads 1 until the word has returned.
   * - 30
     - lane
     - Lane whose copy is read
   * - 29:25
     - table
     - Table number
   * - 24
     - clear
     - Read-and-clear, acted on only for table 18
   * - 19:0
     - addr
     - Word address in the table

A write of ``IND_CTRL`` without bit 31, or while the previous request is
busy, is ignored. Reads return the fields of the last request. The request
carries all five fields at once.

The indirect read is queued once every update beat accepted before it has
been parsed, and ``upd_tready`` is low meanwhile. A commit header that waits
for room in the completion FIFO is parsed only after a record is popped, and a
read requested behind it waits for that pop. The read then waits in the lane's
operation queue behind earlier operations and returns the word as stored at the time it is performed, so
software sees its own earlier writes to that lane. An indirect read of the
protected pairs reads copy 0. A read of the port binding, profile, carve map,
stash valid bits, ACL rule-set roots, result configuration or fast-reroute
configuration returns the register without error flags, and profile word 3
reads as zero.

Unlike a message, an indirect read is not checked against the depth of its
table. The register tables take only the address bits they need, so a read
beyond the depth wraps (address 300 of table 1 reads port 44, address 17 of
table 16 reads rule set 1), and tables 19 and 25 ignore the address.
Software must keep the address of any other table within its depth, because
such a read returns an unspecified word of the lane.

A read of table 18 returns the hit count of rule ``addr`` in that lane in
``IND_DATA0`` (bits 31:0) and ``IND_DATA1`` (bits 47:32). With the clear bit
set, the counter is also set to zero. How the clear is ordered against hits
still in flight is specified in the ACL section.

Failover log and liveness map
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The failover log is described in the Liveness section. Software reads an
entry with ``FO_LO`` and then ``FO_HI``, and the read of ``FO_HI`` removes
it. A read of ``FO_HI`` while the log is empty returns zero and removes
nothing. The entry is removed before the next register read is answered, so a
following ``FO_COUNT``, ``FO_LO`` or ``FO_HI`` sees the next entry.

Writing 1 to bit 31 of ``FO_OVERFLOW`` empties the log and zeroes the lost
count. The clear reaches the log in the cycle in which ``bvalid`` rises for
the write, and from there the ordering given in the Liveness section holds. When a clear and a
read of ``FO_HI`` meet, the read returns the entry it saw and nothing else
is removed, so the clear acts first.

``LIVE_WORDw`` returns the liveness map as applied, the same bits that keys
read. It holds every liveness event accepted before the cycle of the read's
``arvalid`` and ``arready`` handshake and none accepted in or after it.
Software keeps a copy of the map by clearing the log, reading the 128 words,
and then applying the log entries in order.

