Ingress, descriptor ring and egress ports
==========================================

These are the ports of the three front units as the top connects them. Cycle
numbers follow the interface specification. The pins are sampled at the edge
that ends cycle c and the ingress decides in cycle c + 1. Cycle c + 2 is the
tick cycle, in which ``adv_o`` is high, and the gated pipeline clock's edge
at its end is the tick edge.

cyb_ingress
-----------

The ingress runs on the ungated clock. It holds the pin register, the
HUNT / LOCKED / EXPECT / FILL state, the slot counter and the registered
advance.

=====================  ===  ===========================  ==============================================================
Port                   Dir  Type                         Timing and meaning
=====================  ===  ===========================  ==============================================================
``clk_i``              in   1                            ungated clock
``rst_ni``             in   1                            internal datapath reset
``ready_o``            out  1                            equal to ``rst_ni``, input is taken only while it is high
``in_valid_i``         in   1                            pin
``in_block_start_i``   in   1                            pin
``in_llr_i``           in   ``llr_t [11:0][215:0]``      pin, ``[r][c]`` is row 12g + r, column c
``active_i``           in   ``profile_t``                active profile of cyb_ctrl, sampled in cycle c + 1
``epoch_i``            in   ``epoch_t``                  active epoch of cyb_ctrl, sampled in cycle c + 1
``event_o``            out  ``sync_event_t``             missing and misplaced pulses in cycle c + 2, to cyb_ctrl
``adv_o``              out  1                            registered advance, high in the tick cycle, drives the clock gate
``row_llr_o``          out  ``llr_t [11:0][215:0]``      tick cycle: the row group, -32 read as -31
``row_group_o``        out  5                            tick cycle: row group index 0 to 17
``row_real_o``         out  1                            tick cycle: 1 for a row group of a block, 0 for a filler tick
``row_tag_o``          out  ``tag_t``                    tick cycle: tag of the slot (slot index mod RING_DEPTH)
``desc_wr_o``          out  1                            tick cycle: a block was accepted, ``desc_o`` is its descriptor
``desc_o``             out  ``desc_t``                   descriptor of the accepted block (valid 1, aborted 0)
``abort_o``            out  1                            tick cycle: the slot of ``row_tag_o`` is aborted from this tick on
``end_wr_o``           out  1                            tick cycle: set ``chain_end`` of the block at ``end_tag_o``
``end_tag_o``          out  ``tag_t``                    tag whose block ended its chain
=====================  ===  ===========================  ==============================================================

All ``row_*``, ``desc_*``, ``abort_o`` and ``end_*`` outputs come from flops
that are written in cycle c + 1 and are only meaningful while ``adv_o`` is
high. A chain that breaks at a missing block-start is not a tick, so its
``end_wr_o`` is held back and given with the next tick, which is always
long before that block leaves.

cyb_desc_ring
-------------

The ring runs on the gated pipeline clock and contains the pass sequencer
(``cyb_sched``), one set of slot and group counters per stage and one for the
egress. Outputs are combinational from the ring and counter flops, except
that stage 1 sees the ingress descriptor and abort of the same tick.

=====================  ===  =====================================  ==============================================================
Port                   Dir  Type                                   Timing and meaning
=====================  ===  =====================================  ==============================================================
``clk_i``              in   1                                      gated pipeline clock
``rst_ni``             in   1                                      internal datapath reset
``desc_wr_i``          in   1                                      from ``desc_wr_o``
``desc_i``             in   ``desc_t``                             from ``desc_o``
``abort_i``            in   1                                      from ``abort_o``
``abort_tag_i``        in   ``tag_t``                              from ``row_tag_o``
``end_wr_i``           in   1                                      from ``end_wr_o``
``end_tag_i``          in   ``tag_t``                              from ``end_tag_o``
``stage_ctl_o``        out  ``ctl_t [NUM_STAGES-1:0]``             tick: pair and group that stage s + 1 reads (index 0 is stage 1)
``wb_ctl_i``           in   ``ctl_t [NUM_STAGES-1:0]``             tick: each stage's ``ctl_o`` at its write-back
``wb_uncorr_i``        in   ``logic [NUM_STAGES-1:0][11:0]``       tick: each stage's ``uncorr_o`` at its write-back
``aborted_o``          out  ``logic [RING_DEPTH-1:0]``             aborted bit per tag, for write-back cancellation
``live_o``             out  ``logic [RING_DEPTH-1:0]``             per tag: a block was accepted and has neither left nor aborted
``egress_ctl_o``       out  ``ctl_t``                              tick: the row group that leaves, valid only for a whole block
``egress_status_o``    out  ``status_t``                           epoch, flags and uncorr of the leaving block, counts zero
=====================  ===  =====================================  ==============================================================

In every tick, stage s reads slot n = (tau - O_s) div 18 at group
t = (tau - O_s) mod 18. ``ctl.valid`` is 0 before a stage's first slot after
reset. ``ctl.desc`` is the descriptor of B(n), the newer block of the pair,
with its ``aborted`` bit as it stands in that tick. ``ctl.desc.tag`` is
n mod RING_DEPTH. The egress reads row group g of B(n) in tick
18n + g + LAT_TICKS, and ``egress_ctl_o.valid`` is high only when that slot
holds a block that was not aborted.

A write-back is cancelled when ``aborted_o[ctl.desc.tag]`` is set at the
write tick. Each stage's uncorr bits are counted for the tag in its
``wb_ctl_i`` when ``ctl.valid``, ``desc.valid``, not bypassed and not
aborted.

``live_o`` lets the storage check that the ingress never writes a buffer that
still holds a block in flight. A buffer may take block tag T only when the
block it held before is either not live or has moved on to the next slice.

The top enables the clock gate while the datapath reset is active, so the
gated clock runs in reset and the ring's flops see clock edges there.

cyb_egress
----------

=======================  ===  ===========================  ==============================================================
Port                     Dir  Type                         Timing and meaning
=======================  ===  ===========================  ==============================================================
``clk_i``                in   1                            ungated clock, output register
``clk_tick_i``           in   1                            gated pipeline clock, read register
``rst_ni``               in   1                            internal datapath reset
``adv_i``                in   1                            from ``adv_o``
``read_valid_i``         in   1                            from ``egress_ctl_o.valid``
``read_group_i``         in   5                            from ``egress_ctl_o.group``
``status_i``             in   ``status_t``                 from ``egress_status_o``
``plane_ch_i``           in   ``logic [11:0][215:0]``      tick cycle: channel sign of the row group being read
``plane_d_i``            in   ``logic [11:0][215:0]``      tick cycle: decision of the row group being read
``out_valid_o``          out  1                            pin
``out_block_start_o``    out  1                            pin
``out_data_o``           out  ``logic [11:0][179:0]``      pin
``status_valid_o``       out  1                            pin
``status_o``             out  ``status_t``                 pin
=======================  ===  ===========================  ==============================================================

The last hard-plane slice presents row group ``egress_ctl_o.group`` of block
``egress_ctl_o.desc.tag`` combinationally in the tick cycle, and the egress captures
it at the tick edge. The output register is ungated, so the pins show the
row group two cycles after the tick cycle, which is cycle c + 4.

The corrected ones and zeros of a row group are counted in the cycle between
the read register and the output register, and the block totals include
row group 17 in the same cycle, so the status word leaves with that row
group.
