Ansan-DCU
=========

Ansan-DCU is a packet dispatch and completion engine. It hands each
arriving packet to one of 256 threads and releases the results to the
queue manager in dispatch order within each of 4,096 flow-ordering
domains, with 64 ordered semaphores and recovery from hung or failed
threads.

.. toctree::
   :maxdepth: 2

   specification
   interface
   tracker
   semaphores
   verification_plan
   design_review
   known_issues
