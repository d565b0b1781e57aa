Anahuac-TIADC
=============

The calibration engine (``tic_top``):

.. toctree::
   :maxdepth: 2

   interface
   microarchitecture
   differentiator
   loop
   estimator
   verification

The bandwidth-mismatch equalizer (``tic_eq_top``):

.. toctree::
   :maxdepth: 2

   eq_interface
   eq_datapath
   eq_solve
   eq_estimator
   eq_verification

.. toctree::
   :maxdepth: 1

   design_review
