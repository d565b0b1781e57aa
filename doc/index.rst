Anahuac-TIADC
=============

.. toctree::
   :maxdepth: 2

   interface
   microarchitecture
   differentiator
   loop
   verification
   design_review
