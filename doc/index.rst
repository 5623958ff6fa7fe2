Drayton-IFU
===========

Drayton-IFU is the instruction fetch unit of a 64-bit RISC-V application
core. It predicts one 32-byte fetch block per cycle, keeps up to 64 blocks
in flight in its fetch target queue and delivers up to eight micro-ops per
cycle to rename. These pages specify it fully enough to build a reference
model and a testbench without the RTL. Software sees the block only
through the core's performance counters, whose event numbers are given in
``include/dif_ifu_events.h``.

.. toctree::
   :maxdepth: 2

   design
   interface
   units
   predictors
   costs
   ftq
   fetch
   deliver
   verification
   design_review
