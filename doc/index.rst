Sunfish-DSSS
============

Sunfish-DSSS is a burst-mode direct-sequence spread-spectrum receiver for
DBPSK and DQPSK at up to 250 Mcps. These pages are its specification and user
guide.

.. toctree::
   :maxdepth: 2

   interface
   design
   verification
   implementation
   design_review
