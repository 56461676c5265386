Alshain-TTS documentation
=========================

Alshain-TTS is a ten-port time-triggered Ethernet switch IP with a host
port, clone-and-race delivery and fault-tolerant clock synchronization.

* `Interface specification <interface.html>`_ (``interface.rst``): pins,
  frames, timing parameters, registers, tables, errors, resets and the
  outcome of every request collision
* `Microarchitecture <architecture.html>`_ (``architecture.rst``): units,
  pipelines, RAMs, arbiters and budgets
* `Unit interfaces <unit_interfaces.html>`_ (``unit_interfaces.rst``): the
  ports of every block
* `Design review <design_review.html>`_ (``design_review.rst``)
* `Test plan <test_plan.html>`_ (``test_plan.rst``): cases from the
  protocol models
* `Synthesis results <synthesis.html>`_ (``synthesis.rst``)
* `Known issues <known_issues.html>`_ (``known_issues.rst``)
* Unit pages: `buffer system <units/bufsys.html>`_,
  `lookup engine <units/cls.html>`_,
  `commit stage and queues <units/fwd.html>`_,
  `port blocks <units/port.html>`_,
  `RAM wrappers <units/ram.html>`_,
  `register block and host port <units/regs.html>`_,
  `synchronization unit <units/sync.html>`_,
  `time base, schedule and egress <units/timing.html>`_
