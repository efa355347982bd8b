Window storage
==============

The window holds every block from its arrival at the ingress until the
egress has read it. It is built from flip-flops in five slices, each placed
beside the stage that reads it, so a stage only ever talks to its own slice
and to the next one. A block moves from slice s to slice s + 1 while column
pass C_s reads it, and every write of a block goes to wherever that block's
tile is in the tick the write lands. The logical behaviour is the in-place
rule of the interface specification: a read in tick tau sees every write
that landed before tau and none that lands in tau or later. Nothing outside
the window can tell that the storage is sliced.

The numbers below are for the current package constants (L_SOFT = 22,
L_HARD = 11, e_s = 7, 7, 7, 2, so O = 0, 43, 86, 129, 167 and
LAT_TICKS = 214). The RTL takes all of them from the package.

Banks and tiles
---------------

A block is 18 x 18 tiles of 12 x 12 positions. Tile (a, b) holds rows
12a to 12a + 11 and columns 12b to 12b + 11 and is stored in bank
(a + b) mod 18 at address a. A row group a touches address a in every bank,
and a column group b touches address (j - b) mod 18 in bank j, so each
group access reads or writes every bank exactly once. Inside a tile the
positions are kept as [r][c], row r and column c. A column access takes the
transpose, which is wiring, and going between bank order and a group's own
order is a rotation by the group index.

Every slice keeps a small number of buffers, each a full set of 18 banks of
18 tiles. A soft slice picks the buffer of a block from bit 0 of its tag,
which is the slot number modulo 16. The hard plane has five buffers and
keeps a table from tag to buffer, filled when R4's copy of row group 0
lands.

Each tile of each buffer has a resident bit and the tag of the block it
holds. The bit is set when the block's tile arrives and cleared when the
tile is forwarded (or, in slice 4 and the hard plane, after its last use).
A write is applied only to a resident tile whose tag matches the write's
block, so a write that reaches storage already handed to another block is
dropped. In correct operation no write is ever dropped this way, and an
assertion says so.

Every tile has its own write enable, and the storage arrays are written so
that synthesis turns each enable into the tile's clock gate. We do not
instantiate the clock-gate wrapper per tile: each of the 10,400 wrappers
becomes a clock domain of its own in the simulator, and the window
testbench built that way came to about 640 MB of generated C++. With the
arrays the whole top with placeholder stages is about 40 MB. The synthesis
run must therefore have clock gating on for the window, with the library's
integrated clock gate allowed, and must read these arrays as registers,
not as memories.

Slices
------

=========  ============  ========  =====================  ====================================
Slice      Module        Buffers   Fields per position    Passes served
=========  ============  ========  =====================  ====================================
1          entry         2         L, W_R (12 bits)       ingress write, C1 (R1 is cut-through)
2, 3       soft          2         L, W_R, W_C (18 bits)  R_s, C_s
4          last          2         L, W_R, W_C (18 bits)  R4 read and copy, late C3 writes
hard       hard          5         ch, d (2 bits)         C4, R5, C5, egress
=========  ============  ========  =====================  ====================================

Slice 1 has no W_C field. R1 reads W_C as zero and C1 writes its W_C into
slice 2, so W_C is always zero while a block is in slice 1, and the forward
sends zero.

The hard plane is one slice for stages 4 and 5 and the egress. Its ports
are 2 bits per position, one ninth of a soft port, so the neighbour wiring
argument still holds, and one plane from R4 to the egress needs five
buffers where a plane per stage would need seven.

Lifetimes
~~~~~~~~~

Times are ticks after 18k for block B(k), tile (a, b). A tile that arrives
in the tick of its predecessor's last read replaces it at the closing edge
of that tick, after the read has captured the old tile.

========  ==============================  =================================  ==============
Slice     Tile arrives (lands)            Last use                           Next occupant
========  ==============================  =================================  ==============
1         a (ingress)                     18 + b (C1 forward)                36 + a
2         25 + b                          61 + b (C2 forward)                61 + b
3         68 + b                          104 + b (C3 forward)               104 + b
4         111 + b                         129 + a (R4), 126 + b (C3)         147 + b
hard      130 + a (R4 copy)               214 + a (egress)                   220 + a
========  ==============================  =================================  ==============

Forwarding
----------

C_s reads column group b in tick F. Its read register captures the stored
tiles, which is what stage s must see, and the same register starts the
forward. The copy then passes e_s - 1 pipeline registers at the entrance of
slice s + 1 and lands in tick F + e_s. Landing that late is what lets two
buffers per slice do: the block two slots behind takes the tile in the tick
that C_(s+1) forwards it. With e_s = 2 the pipeline is one register.

The copy must carry every write of the block that lands in F or later, so
the row write-back of stage s is split by tile, with
delta = (landing tick) - F = a - b + L_SOFT - 18:

==============  ===========================================================
delta           Where the W_R write of tile (a, b) goes
==============  ===========================================================
below 0         slice s storage
0               slice s side register, merged into the forward output
1 to e_s - 1    the copy pipeline register that holds the tile
e_s or more     slice s + 1 storage; at e_s it lands with the copy and wins
==============  ===========================================================

In bank j the tile of row group a is b = (j - a) mod 18, so the routing is a
fixed function of the row group and the bank. Column write-backs of stage s
land L_SOFT ticks after the forward, after the copy, and always go to slice
s + 1.

Hard plane
----------

R4 reads L, W_R and W_C of row group a in slice 4 and registers
ch = (L < 0) and d = plane_decision(L, W_R, W_C). The register feeds the
row part of stage 4 and the plane copy, which lands one tick late, in tick
130 + a. The only plane read that can fall in that tick is C4 of tile
(17, 0) in tick 147, so C4's read takes the copy through a bypass.

A stage-3 column write of tile (a, b) lands in tick 126 + b. When
a <= b - 3 this is in or after R4's read of row group a. Slice 4 then
reads the old fields in the landing tick and registers the positions where
the new W_C changes the decision together with the new decision, and the
plane applies them one tick later. No plane read falls in between. For
a = b - 3 the update lands in the same tick as the copy and is applied
after it. A stage-4 correction of the same tile and tick writes the same
value.

Hard stages write d only at the positions they flip. Every plane write is a
per-position mask and value, applied in the order copy, stage-3 update,
flips.

Port budget
-----------

Storage writes and reads per bank per tick at full rate:

=========  ===============================  ======  ==========  ========  =====
Slice      Write sources                    Per     Per bank    Per tile  Reads
                                            bank    and buffer
=========  ===============================  ======  ==========  ========  =====
1          ingress L (clears W_R), R1 W_R   2       1           1         1
2, 3       copy, R_(s-1) W_R, R_s W_R,      4       3           2         2
           C_(s-1) W_C
4          copy, R3 W_R, C3 W_C             3       2           2         2
hard       R4 copy, C3 update, R4, C4, R5   6       3           2         4
           and C5 flips
=========  ===============================  ======  ==========  ========  =====

Two writes to one soft tile in one tick are always the copy and a W_R
write with delta = e_s. Two writes to one plane tile are the R4 copy and a
C3 update, or a C3 update and an R4 correction. The reads are C_s and R_s
in a soft slice, R4 and the C3 update read in slice 4, and C4, R5, C5 and
the egress in the hard plane. Every storage array checks its limits with
assertions (writes per bank and buffer, writes per tile).

Flip-flop count
---------------

With 46,656 positions per block:

=========================  ===========  ====================
Storage                    Bits per     Flip-flops
                           position
=========================  ===========  ====================
slice 1                    2 x 12       1,119,744
slices 2 and 3             2 x 2 x 18   3,359,232
slice 4                    2 x 18       1,679,616
hard plane                 5 x 2        466,560
storage total              142          6,625,152
copy pipelines             (6 stages)   746,496
read and side registers                 269,568
resident bits and tags                  21,060
total                                   7,662,276
=========================  ===========  ====================

The architecture's estimate is 6.44 Mb (seven soft blocks and six planes).
The storage itself is 3% over it. The copy pipelines come from e_s: each
tick of e_s above 2 costs 47 Kb at each soft boundary (31 Kb at the first,
whose W_C is zero). A third buffer per slice instead would cost 840 Kb per
slice. These counts come from the parameters and have not yet been checked
against synthesis.

Ports
-----

Every slice runs on the gated pipeline clock and the internal datapath
reset. Tiles use ``cyb_window_pkg::tile_llr_t`` and ``tile_ext_t``
(``[r][c]`` of 12 x 12) and ``tile_bit_t``. Bank-ordered buses have 18
entries, entry j being bank j. A write-back port has the stage's ``ctl_o``,
a row enable (``wr_o`` and not aborted) and a column enable (also not a
chain start), so the ring's aborted bit is applied by the top. ``live_i``
is the ring's ``live_o`` and is used by assertions only.

cyb_window_entry (slice 1)
~~~~~~~~~~~~~~~~~~~~~~~~~~

=================  ===  ===========================  ====================================================
Port               Dir  Type                         Meaning
=================  ===  ===========================  ====================================================
``row_valid_i``    in   1                            a real row group in this tick
``row_group_i``    in   ``group_t``                  its row group
``row_tag_i``      in   ``tag_t``                    its slot tag
``row_llr_i``      in   ``half_llr_t``               the row group's LLRs
``live_i``         in   ``logic [15:0]``             live bit per tag
``ctl_i``          in   ``ctl_t``                    stage 1 read control of this tick
``rd_ctl_o``       out  ``ctl_t``                    registered, to stage 1
``rd_llr_o``       out  ``llr_t [11:0][431:0]``      registered stage 1 input
``rd_ext_o``       out  ``ext_t [11:0][431:0]``      registered W_other (column W_R, row zero)
``wb_ctl_i``       in   ``ctl_t``                    stage 1 ``ctl_o``
``wb_row_en_i``    in   1                            write the row part
``wb_ext_i``       in   ``ext_t [11:0][431:0]``      stage 1 ``ext_o``
``fwd_o``          out  ``fwd_t``                    forward to slice 2
=================  ===  ===========================  ====================================================

cyb_window_soft (slices 2 and 3) and cyb_window_last (slice 4)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both take the parameter ``COPY_TICKS``, which is e_s of the boundary they
receive from.

=====================  ===  ===========================  ================================================
Port                   Dir  Type                         Meaning
=====================  ===  ===========================  ================================================
``fwd_i``              in   ``fwd_t``                    forward from the previous slice
``live_i``             in   ``logic [15:0]``             live bit per tag
``prev_wb_ctl_i``      in   ``ctl_t``                    previous stage ``ctl_o``
``prev_wb_row_en_i``   in   1                            its row enable
``prev_wb_col_en_i``   in   1                            its column enable
``prev_wb_ext_i``      in   ``ext_t [11:0][431:0]``      its ``ext_o``
``ctl_i``              in   ``ctl_t``                    this stage's read control
``rd_ctl_o``           out  ``ctl_t``                    registered
=====================  ===  ===========================  ================================================

The soft slice adds:

=====================  ===  ===========================  ================================================
Port                   Dir  Type                         Meaning
=====================  ===  ===========================  ================================================
``rd_llr_o``           out  ``llr_t [11:0][431:0]``      registered stage input
``rd_ext_o``           out  ``ext_t [11:0][431:0]``      registered W_other
``wb_ctl_i``           in   ``ctl_t``                    this stage's ``ctl_o``
``wb_row_en_i``        in   1                            its row enable
``wb_ext_i``           in   ``ext_t [11:0][431:0]``      its ``ext_o``
``fwd_o``              out  ``fwd_t``                    forward to the next slice
=====================  ===  ===========================  ================================================

The last slice adds:

=====================  ===  ===========================  ================================================
Port                   Dir  Type                         Meaning
=====================  ===  ===========================  ================================================
``dec_row_o``          out  ``half_bit_t``               registered R4 decisions, row part of stage 4
``copy_o``             out  ``plane_copy_t``             R4 copy to the hard plane
``update_o``           out  ``plane_update_t``           stage-3 update to the hard plane
=====================  ===  ===========================  ================================================

cyb_window_hard (hard plane)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  ===  ===========================  ================================================
Port                   Dir  Type                         Meaning
=====================  ===  ===========================  ================================================
``copy_i``             in   ``plane_copy_t``             from slice 4
``update_i``           in   ``plane_update_t``           from slice 4
``live_i``             in   ``logic [15:0]``             live bit per tag
``ctl4_i``             in   ``ctl_t``                    stage 4 read control (C4 column part)
``dec_col4_o``         out  ``half_bit_t``               registered, column part of stage 4
``ctl5_i``             in   ``ctl_t``                    stage 5 read control
``rd_ctl5_o``          out  ``ctl_t``                    registered, to stage 5
``dec5_o``             out  ``logic [11:0][431:0]``      registered stage 5 input
``wb4_*``, ``wb5_*``   in                                hard write-backs: ``ctl_o``, row and column
                                                         enables, ``flip_o``, ``flip_val_o``
``egress_ctl_i``       in   ``ctl_t``                    the row group that leaves
``plane_ch_o``         out  ``half_bit_t``               combinational, captured by the egress
``plane_d_o``          out  ``half_bit_t``               combinational
=====================  ===  ===========================  ================================================

Bundles
~~~~~~~

``fwd_t`` carries a column group in bank order: ``valid``, ``tag`` of the
forwarded block, ``group`` (the column b), and per bank the resident bit and
the L, W_R and W_C tiles. ``plane_copy_t`` carries ``valid``, ``tag``,
``group`` (the row a) and per bank the d and ch tiles. ``plane_update_t``
carries ``valid``, ``tag``, ``group`` (the column b) and per bank a mask
and the new d.

The window needs from the descriptor ring only ``stage_ctl_o``,
``aborted_o``, ``live_o`` and ``egress_ctl_o``, and from the ingress its
``row_*`` outputs. A stage's read of slot n uses tag n mod 16 for the row
part and tag n - 1 for the column part.

Verification
------------

A window testbench drives the five slices with the pass schedule of the
package and random write-backs in place of the stages: random W_R and W_C,
sparse flips whose value is the complement of the bit read, write enables
dropped at random, two aborted slots and a chain break. A model of the
in-place rule, written from the interface specification, gives the value
of every stage read and every egress row. Over 60 blocks it compares about
30 million positions per run, with every ownership, merge and budget
assertion on. It passes on four seeds (one of them without aborts) at the
current constants. Because the window's designer wrote both the model and
the RTL, this is a designer's check and not the independent one of the
harness. The testbench is not yet part of ``make test``.

A top-level bring-up run with placeholder soft stages (latency-correct,
writing W = 0) and both hard stages disabled over APB checks that every
output row is the sign of its LLRs, at full rate and with 30% input gaps.
