======================
Electrum-ROC
======================

.. toctree::
   :maxdepth: 1

   interface
   command
   registers
   event_format
   link_format
   microarchitecture
   region
   readout
   trigger
   event_builder
   sort
   guard
   reference_model
   testbench
   test_plan
   design_review
   release
