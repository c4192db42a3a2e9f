Comoe-L2
========

This is the specification of Comoe-L2 release 1.0, whose VERSION register reads 0x00010000.

* `Architecture <architecture.rst>`_
* `Interface <interface.rst>`_
* `Protocol <protocol.rst>`_
* `Registers <registers.rst>`_
* `Implementation <implementation.rst>`_
* `Verification <verification.rst>`_
* `Design Review <design_review.rst>`_
* `Known Issues <known_issues.rst>`_
