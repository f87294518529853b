# Known issues

- pkd_seq with no valid bank: the sequencer runs each window as a one-layer job on a bank that no load owns and erases every output, while the scratchpad checker's `read_valid` rule forbids any engine or post-processing read of an invalid bank; no test reaches this case yet, and the specification has to choose between allowing such reads and routing erased windows around the engine.
