# Known issues

- top_e2e: the chain locks and delivers its first LLR frame with 0 of 776 bits wrong (matched to sent frame 7 of 9), but only 1 of the 4 frames the test expects arrives within its 300,032-clock clean-channel window, so the moderate-SNR channel and the reset under traffic are not reached.
- pkd_seq with no valid bank: the sequencer runs each window as a one-layer job on a bank that no load owns and erases every output, while the scratchpad checker's `read_valid` rule forbids any engine or post-processing read of an invalid bank; no test reaches this case yet, and the specification has to choose between allowing such reads and routing erased windows around the engine.
