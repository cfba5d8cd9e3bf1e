"""Environment of the group-correlator acquisition unit in its harness dv/tb/acq/acg_tb_acq.sv:
agents of the register window, the DMA read memory, the map sink, the handover command
responder and the sample players, the record scoreboard against acg_model.acq, the
environment and the test base. One class per module."""
