Hadleigh-DPD
============

.. toctree::
   :maxdepth: 2

   architecture
   interface
   units/cfr
   units/actuator
   units/observation
   units/solver
   units/lms
   units/control
   design_review
   testplan
