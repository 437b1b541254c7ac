# Wight-ACL

Wight-ACL classifies frames, looks up routes and applies access control for
an automotive central gateway. Every frame of 26 ports gets its decision at a
fixed delay after its header completes, and the policy switches between two
epoch views at one timebase instant. The design is one 400 MHz clock domain
in hand-written SystemVerilog, targeting ASAP7.

```
 header snoops   CAN records
      |               |
 +----v-----+  +------v------+      +------------------+
 | Ethernet |  | CAN key     |      | host register    |
 | parsers  |  | builder     |      | file (AXI4-Lite) |
 +----+-----+  +------+------+      +--------+---------+
      |               |                      |
      +-------+-------+             +--------v---------+
              |                     | epoch controller |
       +------v-------+             +--------+---------+
       |   calendar   |<--- epoch ----------+
       +------+-------+                      |
              | one lookup a slot   +--------v---------+
   +----------+-----------+         |    timebase      |
   |          |           |         +------------------+
+--v-----+ +--v-------+ +-v----+
| hashed | | ACL scan | | trie |
| tables | |          | |      |
+--+-----+ +--+-------+ +-+----+
   |          |           |
   +----------v-----------+
              |
        +-----v------+     +---------------+
        |  resolve   +---->| release line  +---> decisions
        +------------+     +---------------+
```

## Features

- Shared package with both builds (large and small) and the unit contract.
- Memory wrappers: one-port RAM, SECDED encoder and decoder, ECC RAM.

## Checks

```
make ci
```

runs lint on both builds, every unit test, and the elaboration check for
latches, loops and undriven or multiply driven nets. `make vtest` runs the
unit tests under Verilator and `make model` runs the protocol models, both
outside CI. The tools behind each step and their versions are listed in
[tools/README.rst](tools/README.rst).
