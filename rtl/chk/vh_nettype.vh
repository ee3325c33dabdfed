// Read ahead of the design in the checker lint, so that a bind to a missing net fails
`default_nettype none
