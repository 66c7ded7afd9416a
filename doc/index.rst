Gusset-TOE
==========

Gusset-TOE is a trigger-to-order bridge. It takes triggers from two redundant
10 Gb/s multicast UDP feeds, keeps the first valid copy of each trigger ID,
and sends the order it names on one of 64 hardware TCP sessions over two
10 Gb/s order ports. The block runs on one 312.5 MHz clock and targets the
ASAP7 PDK.

The interface specification is the reference for the ports, the registers
and the behaviour seen from outside, and the register header
``sw/gsk_regs.h`` follows it.

.. toctree::
   :maxdepth: 2

   interface
   architecture
   unit_interfaces
   dedup
   sched
   risk
   tcp_tx
   retx
   tcp_rx
   mac_tx
   host_if
   synthesis
   coverage
   formal
   layout
   mutants
   models
   design_review
   known_issues
