Berezina-ATTN
=============

.. toctree::
   :maxdepth: 2

   interface
   microarchitecture
   scheduler
   compute
   append
   synthesis
   ordering_model
   formal
   design_review
   testplan
