Berezina-ATTN
=============

.. toctree::
   :maxdepth: 2

   interface
   microarchitecture
   scheduler
   compute
   ordering_model
   formal
   design_review
