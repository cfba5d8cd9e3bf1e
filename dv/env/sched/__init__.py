"""Environment of the scheduler harness: command items and sequences, host driver, monitor,
the scheduler's reference model and the grant checker against it. One class per module."""
