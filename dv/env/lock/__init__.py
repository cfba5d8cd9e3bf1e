"""Environment of the lock, C/N0 and bit-sync unit in its harness dv/tb/lock/acg_tb_lock.sv:
the accumulator-level signal model, the epoch driver, the output and event monitor, the register
agent, the scoreboard against acg_model.lock, the environment and the test base. One class per
module. The signal model (lock_signal) imports neither cocotb nor pyuvm, so that the model's
self-checks use it too."""
