Throttle
--------

The throttle counts late and unused feedback per engine over a window of
``cfg.throttle_window`` issued prefetches of that engine. At each window end
it lowers the engine's degree cap by one (not below 1) when the unused share
is above ``cfg.throttle_unused`` / 256, and raises it by one (not above 9)
when the share is below half of that.
