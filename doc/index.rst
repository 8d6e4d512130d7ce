Pergola-DSP
===========

Pergola-DSP is a cluster of VLIW DSP cores that finds permanent datapath faults at boot and works around them, with per-element fault maps, same-cycle rerouting of operations, a program rebinding engine and cluster-level task remapping.

.. toctree::
   :maxdepth: 2

   overview
   isa
   pipeline
   memory
   interface
   fault_model
   repair
   microarchitecture
   verification
   design_review
