"""Reference model of Roanoke-QCP: instruction set, issue, timeline, DSP and top level."""
