Cantaloupe-MIMO
===============

.. toctree::
   :maxdepth: 2

   interface
   architecture
   numerics
   numerics/cond
   numerics/gram
   numerics/chol
   numerics/solve
   numerics/comb
   numerics/demap
   numerics/tpd
   numerics/irc
   units/ctl
   units/fetch
   units/cond
   units/wpath
   units/comb
   units/tpd
   units/wr
   units/ram
   design_review
   testplan
   known_issues
