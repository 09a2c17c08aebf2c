Lahnstein-LRP documents
=======================

The documents of the block are written in reStructuredText and kept in this folder.

=====================================  ========================  =====================================================
Title                                  File                      Content
=====================================  ========================  =====================================================
Lahnstein-LRP interface specification  ``interface.rst``         ports, formats, algorithms, registers, errors and
                                                                 contention rules, complete enough to verify from
Design review                          ``design_review.rst``     faults found in the plan, their fixes and the tests
                                                                 that cover them
Known issues                           ``known_issues.rst``      failing tests, missed targets and unbuilt features
Unit notes                             ``spec/<unit>.rst``       the designers' notes on each unit's internals, whose
                                                                 port-level rules are part of the specification
=====================================  ========================  =====================================================
