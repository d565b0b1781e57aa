Anahuac-TIADC
=============

.. toctree::
   :maxdepth: 2

   interface
   microarchitecture
   differentiator
   loop
   estimator
   verification
   design_review
