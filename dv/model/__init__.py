"""Reference model of the gate, written from the interface specification."""
