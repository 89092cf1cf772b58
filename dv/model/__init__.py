"""Device, PHY and consistency models for the top-level tests."""
